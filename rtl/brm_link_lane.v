`include "brm_defs.vh"

// One linker distance lane, three register stages deep. The result is a sort
// key with the pair's invalid flag on top, so an invalid pair loses to every
// valid one in the minimum trees.
module brm_link_lane (
    input  wire                   clk,
    input  wire [ `BRM_ETA_W-1:0] a_eta,
    input  wire [`BRM_LPHI_W-1:0] a_lphi,
    input  wire                   a_valid,
    input  wire [ `BRM_ETA_W-1:0] b_eta,
    input  wire [`BRM_LPHI_W-1:0] b_lphi,
    input  wire                   b_valid,
    output wire [ `BRM_DIST2_W:0] m_key
);

  localparam ETA_W = `BRM_ETA_W;
  localparam LPHI_W = `BRM_LPHI_W;
  localparam DIST2_W = `BRM_DIST2_W;
  localparam DETA_W = ETA_W + 1;
  localparam DLPHI_W = LPHI_W + 1;
  localparam SQ_ETA_W = 2 * DETA_W - 2;
  localparam SQ_LPHI_W = 2 * DLPHI_W - 2;

  // Differences
  reg [ DETA_W-1:0] deta_reg;
  reg [DLPHI_W-1:0] dlphi_reg;
  reg               diff_valid_reg;

  always @(posedge clk) begin
    deta_reg       <= {a_eta[ETA_W-1], a_eta} - {b_eta[ETA_W-1], b_eta};
    dlphi_reg      <= {a_lphi[LPHI_W-1], a_lphi} - {b_lphi[LPHI_W-1], b_lphi};
    diff_valid_reg <= a_valid & b_valid;
  end

  // Squares. The magnitude of a difference is at most 2^(W-1) - 1, so the
  // square fits in 2W - 2 bits.
  wire signed [   DETA_W-1:0] deta_s = $signed(deta_reg);
  wire signed [  DLPHI_W-1:0] dlphi_s = $signed(dlphi_reg);
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ 2*DETA_W-1:0] deta_prod = deta_s * deta_s;
  wire signed [2*DLPHI_W-1:0] dlphi_prod = dlphi_s * dlphi_s;
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [ SQ_ETA_W-1:0] sq_eta_reg;
  reg         [SQ_LPHI_W-1:0] sq_lphi_reg;
  reg                         sq_valid_reg;

  always @(posedge clk) begin
    sq_eta_reg   <= deta_prod[SQ_ETA_W-1:0];
    sq_lphi_reg  <= dlphi_prod[SQ_LPHI_W-1:0];
    sq_valid_reg <= diff_valid_reg;
  end

  // Sum and key
  reg [DIST2_W:0] key_reg;

  always @(posedge clk) begin
    key_reg <= {
      ~sq_valid_reg,
      {{(DIST2_W - SQ_ETA_W) {1'b0}}, sq_eta_reg} + {{(DIST2_W - SQ_LPHI_W) {1'b0}}, sq_lphi_reg}
    };
  end

  assign m_key = key_reg;

endmodule
