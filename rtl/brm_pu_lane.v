`include "brm_defs.vh"
`include "brm_pu_tables.vh"

// One distance lane of the pile-up weight engine. The lane keeps one charged
// candidate for the whole region, with its pT^2 normalized once at the start,
// and meets a new neutral every cycle. Seven stages turn each pair into the
// term pT^2 / d2 in units of 2^-24: differences, squares, d2 with the cone
// test, normalization of d2, reciprocal, product and alignment shift.
module brm_pu_lane (
    input  wire                     clk,
    input  wire                     load_square,
    input  wire                     load_mantissa,
    input  wire [    `BRM_PT_W-1:0] c_pt,
    input  wire                     c_active,
    input  wire [   `BRM_ETA_W-1:0] c_eta,
    input  wire [  `BRM_LPHI_W-1:0] c_lphi,
    input  wire [   `BRM_ETA_W-1:0] n_eta,
    input  wire [  `BRM_LPHI_W-1:0] n_lphi,
    input  wire [  `BRM_CONE_W-1:0] rmin2,
    input  wire [  `BRM_CONE_W-1:0] r0_2,
    output wire [`BRM_PU_SUM_W-1:0] m_term
);

  localparam PT_W = `BRM_PT_W;
  localparam ETA_W = `BRM_ETA_W;
  localparam LPHI_W = `BRM_LPHI_W;
  localparam CONE_W = `BRM_CONE_W;
  localparam DIST2_W = `BRM_DIST2_W;
  localparam TERM_W = `BRM_PU_SUM_W;

  localparam SQ_PT_W = 2 * PT_W;
  localparam MANT_W = 16;
  localparam EXP_W = 5;
  localparam DETA_W = ETA_W + 1;
  localparam DLPHI_W = LPHI_W + 1;
  localparam SQ_ETA_W = 2 * DETA_W - 2;
  localparam SQ_LPHI_W = 2 * DLPHI_W - 2;

  // d2 inside the cone is below R0_2, so it fits the cone width
  localparam D2_W = CONE_W;
  localparam INDEX_W = 6;
  localparam STEP_FRAC_W = 12;
  localparam FRAC_W = INDEX_W + STEP_FRAC_W;
  localparam RCP_W = 17;
  localparam RCP_STEP_W = 10;
  localparam RCP_ACC_W = RCP_W + STEP_FRAC_W;
  localparam [STEP_FRAC_W-1:0] RCP_ROUND = 12'h7ff;
  localparam PROD_W = 32;
  localparam SHIFT_W = 6;
  localparam ALIGN = 26;
  localparam WIDE_W = PROD_W + ALIGN;
  localparam ALIGNED_W = WIDE_W - 6;
  localparam [SHIFT_W-1:0] SHIFT_BIAS = 33;

  localparam N_ENTRIES = 1 << INDEX_W;
  localparam [N_ENTRIES*RCP_W-1:0] RCP_BASE = `BRM_PU_RCP_BASE;
  localparam [N_ENTRIES*RCP_STEP_W-1:0] RCP_STEP = `BRM_PU_RCP_STEP;

  // Charged pT squared, normalized to 16 bits
  reg  [SQ_PT_W-1:0] sq_pt_reg;
  reg                active_reg;
  reg  [ MANT_W-1:0] mant_reg;
  reg  [  EXP_W-1:0] exp_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQ_PT_W-1:0] sq_pt_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  EXP_W-1:0] sq_pt_lead;

  always @(posedge clk) begin
    if (load_square) begin
      sq_pt_reg  <= {{PT_W{1'b0}}, c_pt} * {{PT_W{1'b0}}, c_pt};
      active_reg <= c_active && (c_pt != {PT_W{1'b0}});
    end
  end

  brm_pu_normalize #(
      .W    (SQ_PT_W),
      .POS_W(EXP_W)
  ) u_sq_pt_norm (
      .value (sq_pt_reg),
      .m_norm(sq_pt_norm),
      .m_lead(sq_pt_lead)
  );

  // An inactive lane gets a zero mantissa, so its terms are zero
  always @(posedge clk) begin
    if (load_mantissa) begin
      mant_reg <= active_reg ? sq_pt_norm[SQ_PT_W-1-:MANT_W] : {MANT_W{1'b0}};
      exp_reg  <= sq_pt_lead;
    end
  end

  // Differences
  reg [ DETA_W-1:0] deta_reg;
  reg [DLPHI_W-1:0] dlphi_reg;

  always @(posedge clk) begin
    deta_reg  <= {n_eta[ETA_W-1], n_eta} - {c_eta[ETA_W-1], c_eta};
    dlphi_reg <= {n_lphi[LPHI_W-1], n_lphi} - {c_lphi[LPHI_W-1], c_lphi};
  end

  // Squares, each magnitude below 2^(W-1) so the square fits 2W - 2 bits
  wire signed [DETA_W-1:0] deta_s = $signed(deta_reg);
  wire signed [DLPHI_W-1:0] dlphi_s = $signed(dlphi_reg);
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*DETA_W-1:0] deta_prod = deta_s * deta_s;
  wire signed [2*DLPHI_W-1:0] dlphi_prod = dlphi_s * dlphi_s;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SQ_ETA_W-1:0] sq_eta_reg;
  reg [SQ_LPHI_W-1:0] sq_lphi_reg;

  always @(posedge clk) begin
    sq_eta_reg  <= deta_prod[SQ_ETA_W-1:0];
    sq_lphi_reg <= dlphi_prod[SQ_LPHI_W-1:0];
  end

  // d2 and the cone
  wire [DIST2_W-1:0] dist2 = {{(DIST2_W - SQ_ETA_W) {1'b0}}, sq_eta_reg} +
      {{(DIST2_W - SQ_LPHI_W) {1'b0}}, sq_lphi_reg};
  wire in_cone = dist2 > {{(DIST2_W - CONE_W) {1'b0}}, rmin2} &&
      dist2 < {{(DIST2_W - CONE_W) {1'b0}}, r0_2};
  reg [D2_W-1:0] dist2_reg;
  reg cone_reg;

  always @(posedge clk) begin
    dist2_reg <= dist2[D2_W-1:0];
    cone_reg  <= in_cone;
  end

  // Normalized d2: x = d2 << (19 - e), bit 19 set
  /* verilator lint_off UNUSEDSIGNAL */
  wire [D2_W-1:0] dist2_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EXP_W-1:0] dist2_lead;
  reg [FRAC_W-1:0] frac_reg;
  reg [EXP_W-1:0] dist2_exp_reg;
  reg cone_norm_reg;

  brm_pu_normalize #(
      .W    (D2_W),
      .POS_W(EXP_W)
  ) u_dist2_norm (
      .value (dist2_reg),
      .m_norm(dist2_norm),
      .m_lead(dist2_lead)
  );

  always @(posedge clk) begin
    frac_reg      <= dist2_norm[D2_W-2:1];
    dist2_exp_reg <= dist2_lead;
    cone_norm_reg <= cone_reg;
  end

  // Reciprocal. RT - ((RD * g + 2048) >> 12) is computed as
  // ((RT << 12) + 2047 - RD * g) >> 12, which is the same value.
  wire [INDEX_W-1:0] rcp_index = frac_reg[FRAC_W-1:STEP_FRAC_W];
  wire [STEP_FRAC_W-1:0] rcp_frac = frac_reg[STEP_FRAC_W-1:0];
  wire [RCP_W-1:0] rcp_base_table[0:N_ENTRIES-1];
  wire [RCP_STEP_W-1:0] rcp_step_table[0:N_ENTRIES-1];

  genvar entry;
  generate
    for (entry = 0; entry < N_ENTRIES; entry = entry + 1) begin : g_rcp_table
      assign rcp_base_table[entry] = RCP_BASE[RCP_W*entry+:RCP_W];
      assign rcp_step_table[entry] = RCP_STEP[RCP_STEP_W*entry+:RCP_STEP_W];
    end
  endgenerate

  wire [RCP_W-1:0] rcp_base = rcp_base_table[rcp_index];
  wire [RCP_STEP_W-1:0] rcp_step = rcp_step_table[rcp_index];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RCP_ACC_W-1:0] rcp_acc = {rcp_base, RCP_ROUND} -
      {{(RCP_ACC_W - RCP_STEP_W) {1'b0}}, rcp_step} * {{(RCP_ACC_W - STEP_FRAC_W) {1'b0}}, rcp_frac};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SHIFT_W-1:0] shift_sum = SHIFT_BIAS + {1'b0, dist2_exp_reg} - {1'b0, exp_reg};
  reg [RCP_W-1:0] rcp_reg;
  reg [SHIFT_W-1:0] shift_reg;
  reg cone_rcp_reg;

  always @(posedge clk) begin
    rcp_reg      <= rcp_acc[RCP_ACC_W-1:STEP_FRAC_W];
    shift_reg    <= shift_sum;
    cone_rcp_reg <= cone_norm_reg;
  end

  // Product, below 2^32 because the mantissa is below 2^16 and rcp at most 2^16
  reg [PROD_W-1:0] prod_reg;
  reg [SHIFT_W-1:0] prod_shift_reg;
  reg cone_prod_reg;

  always @(posedge clk) begin
    prod_reg       <= {{(PROD_W - MANT_W) {1'b0}}, mant_reg} * {{(PROD_W - RCP_W) {1'b0}}, rcp_reg};
    prod_shift_reg <= shift_reg;
    cone_prod_reg  <= cone_rcp_reg;
  end

  // Alignment. The shift right by 33 + e - k stands for q << h with
  // h = k - e - 7, and lies in 6 to 52 for a pair inside the cone.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] wide = {prod_reg, {ALIGN{1'b0}}} >> prod_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ALIGNED_W-1:0] aligned = wide[ALIGNED_W-1:0];
  wire over = |aligned[ALIGNED_W-1:TERM_W];
  reg [TERM_W-1:0] term_reg;

  always @(posedge clk) begin
    if (!cone_prod_reg) term_reg <= {TERM_W{1'b0}};
    else if (over) term_reg <= {TERM_W{1'b1}};
    else term_reg <= aligned[TERM_W-1:0];
  end

  assign m_term = term_reg;

endmodule
