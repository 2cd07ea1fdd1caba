`include "brm_defs.vh"

// Tau words of one event. At s_rec_valid we copy the records into our own
// registers, because the sum unit writes the next event's records in place.
// Tau 0 enters the first stage straight from the sum unit and the others follow
// from a shift queue, one per cycle, which keeps a record select out of the
// cycle of the isolation product. Beat t leaves 2 + t cycles after s_rec_valid.
module brm_tau_out #(
    parameter N_TAUS = 8
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                s_rec_valid,
    input  wire [                  N_TAUS-1:0] s_rec_found,
    input  wire [       N_TAUS*`BRM_ETA_W-1:0] s_rec_eta,
    input  wire [       N_TAUS*`BRM_PHI_W-1:0] s_rec_phi,
    input  wire [   N_TAUS*`BRM_TAU_SUM_W-1:0] s_rec_pt,
    input  wire [   N_TAUS*`BRM_TAU_SUM_W-1:0] s_rec_iso,
    input  wire [ N_TAUS*`BRM_TAU_COUNT_W-1:0] s_rec_prongs,
    input  wire [ N_TAUS*`BRM_TAU_COUNT_W-1:0] s_rec_strips,
    input  wire [N_TAUS*`BRM_TAU_CHARGE_W-1:0] s_rec_charge,
    input  wire [               `BRM_ID_W-1:0] s_rec_id,
    input  wire [        `BRM_JET_FLAGS_W-1:0] s_rec_flags,
    input  wire [      `BRM_TAU_ISO_REL_W-1:0] s_rec_iso_rel,
    input  wire                                s_rec_overflow,
    output wire [             `BRM_DATA_W-1:0] m_axis_tau_tdata,
    output wire                                m_axis_tau_tvalid,
    output wire                                m_axis_tau_tlast,
    output wire [            `BRM_TUSER_W-1:0] m_axis_tau_tuser,
    output wire                                ev_tau_overflow
);

  localparam ETA_W = `BRM_ETA_W;
  localparam PHI_W = `BRM_PHI_W;
  localparam ID_W = `BRM_ID_W;
  localparam FLAGS_W = `BRM_JET_FLAGS_W;
  localparam DATA_W = `BRM_DATA_W;
  localparam USER_W = `BRM_TUSER_W;
  localparam REL_W = `BRM_TAU_ISO_REL_W;
  localparam STEP_W = `BRM_TAU_STEP_W;
  localparam SUM_W = `BRM_TAU_SUM_W;
  localparam COUNT_W = `BRM_TAU_COUNT_W;
  localparam CHARGE_W = `BRM_TAU_CHARGE_W;
  localparam PT_W = `BRM_TAU_PT_W;
  localparam PT_SHIFT = `BRM_TAU_PT_SHIFT;
  localparam PRONGS_W = `BRM_TAU_PRONGS_W;
  localparam WCHARGE_W = `BRM_TAU_WCHARGE_W;
  localparam ISO_W = `BRM_TAU_ISO_W;
  localparam PROD_W = SUM_W + REL_W;
  localparam ERROR_BIT = `BRM_FLAG_ERROR;
  localparam REC_W = 1 + ETA_W + PHI_W + 2 * SUM_W + 2 * COUNT_W + CHARGE_W;
  localparam integer LAST = N_TAUS - 1;
  localparam [STEP_W-1:0] LAST_TAU = LAST[STEP_W-1:0];

  genvar k;

  // Records packed one per slot: found, eta, phi, P, I, n, m, Q
  wire [N_TAUS*REC_W-1:0] incoming;

  generate
    for (k = 0; k < N_TAUS; k = k + 1) begin : g_pack
      assign incoming[k*REC_W+:REC_W] = {
        s_rec_found[k],
        s_rec_eta[k*ETA_W+:ETA_W],
        s_rec_phi[k*PHI_W+:PHI_W],
        s_rec_pt[k*SUM_W+:SUM_W],
        s_rec_iso[k*SUM_W+:SUM_W],
        s_rec_prongs[k*COUNT_W+:COUNT_W],
        s_rec_strips[k*COUNT_W+:COUNT_W],
        s_rec_charge[k*CHARGE_W+:CHARGE_W]
      };
    end
  endgenerate

  // Issue counter
  reg busy_reg;
  reg [STEP_W-1:0] index_reg;

  wire issue = s_rec_valid | busy_reg;
  wire [STEP_W-1:0] index = s_rec_valid ? {STEP_W{1'b0}} : index_reg;
  wire issue_last = issue & (index == LAST_TAU);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      index_reg <= {STEP_W{1'b0}};
    end else if (issue) begin
      busy_reg  <= ~issue_last;
      index_reg <= index + 1'b1;
    end
  end

  // Own copy: taus 1 and up in a shift queue, and the event context
  reg [(N_TAUS-1)*REC_W-1:0] queue_reg;
  reg [ID_W-1:0] id_reg;
  reg [FLAGS_W-1:0] flags_reg;
  reg [REL_W-1:0] iso_rel_reg;
  reg overflow_reg;

  always @(posedge clk) begin
    if (s_rec_valid) begin
      queue_reg <= incoming[N_TAUS*REC_W-1:REC_W];
    end else if (busy_reg) begin
      queue_reg <= {queue_reg[(N_TAUS-1)*REC_W-1-:REC_W], queue_reg[(N_TAUS-1)*REC_W-1:REC_W]};
    end
  end

  always @(posedge clk) begin
    if (s_rec_valid) begin
      id_reg       <= s_rec_id;
      flags_reg    <= s_rec_flags;
      iso_rel_reg  <= s_rec_iso_rel;
      overflow_reg <= s_rec_overflow;
    end
  end

  // Tau of this cycle
  wire [REC_W-1:0] record = s_rec_valid ? incoming[0+:REC_W] : queue_reg[0+:REC_W];
  wire [REL_W-1:0] iso_rel = s_rec_valid ? s_rec_iso_rel : iso_rel_reg;

  wire found = record[REC_W-1];
  wire [ETA_W-1:0] eta = record[REC_W-2-:ETA_W];
  wire [PHI_W-1:0] phi = record[REC_W-2-ETA_W-:PHI_W];
  wire [SUM_W-1:0] pt = record[2*COUNT_W+CHARGE_W+SUM_W+:SUM_W];
  wire [SUM_W-1:0] iso = record[2*COUNT_W+CHARGE_W+:SUM_W];
  wire [COUNT_W-1:0] prongs = record[COUNT_W+CHARGE_W+:COUNT_W];
  wire [COUNT_W-1:0] strips = record[CHARGE_W+:COUNT_W];
  wire [CHARGE_W-1:0] charge = record[0+:CHARGE_W];

  // Decay mode
  reg [2:0] mode;

  always @(*) begin
    if (prongs == 1) begin
      mode = (strips == {COUNT_W{1'b0}}) ? `BRM_TAU_MODE_ONE : `BRM_TAU_MODE_ONE_PI0;
    end else if (prongs == 2) begin
      mode = `BRM_TAU_MODE_TWO;
    end else if (prongs == 3) begin
      mode = (strips == {COUNT_W{1'b0}}) ? `BRM_TAU_MODE_THREE : `BRM_TAU_MODE_THREE_PI0;
    end else begin
      mode = `BRM_TAU_MODE_OTHER;
    end
  end

  // Clamps
  wire pt_clamp = |pt[SUM_W-1:PT_SHIFT+PT_W];
  wire [PT_W-1:0] pt_field = pt_clamp ? {PT_W{1'b1}} : pt[PT_SHIFT+:PT_W];
  wire iso_clamp = |iso[SUM_W-1:PT_SHIFT+ISO_W];
  wire [ISO_W-1:0] iso_field = iso_clamp ? {ISO_W{1'b1}} : iso[PT_SHIFT+:ISO_W];
  wire [PRONGS_W-1:0] prongs_field = (|prongs[COUNT_W-1:PRONGS_W]) ? {PRONGS_W{1'b1}} :
                                     prongs[PRONGS_W-1:0];
  wire charge_sign = charge[CHARGE_W-1];
  wire charge_high = ~charge_sign & (|charge[CHARGE_W-2:WCHARGE_W-1]);
  wire charge_low = charge_sign & ~(&charge[CHARGE_W-2:WCHARGE_W-1]);
  wire [WCHARGE_W-1:0] charge_field = charge_high ? {1'b0, {(WCHARGE_W - 1) {1'b1}}} :
                                      charge_low ? {1'b1, {(WCHARGE_W - 1) {1'b0}}} :
                                      charge[WCHARGE_W-1:0];

  // Isolation product on the full 29-bit P. A pT held to fewer bits flips the
  // decision for large taus with a large isolation sum.
  wire [PROD_W-1:0] iso_product = {{SUM_W{1'b0}}, iso_rel} * {{REL_W{1'b0}}, pt};

  reg first_valid_reg;
  reg first_last_reg;
  reg first_head_reg;
  reg first_found_reg;
  reg [ETA_W-1:0] first_eta_reg;
  reg [PHI_W-1:0] first_phi_reg;
  reg [2:0] first_mode_reg;
  reg [PT_W-1:0] first_pt_reg;
  reg first_saturated_reg;
  reg [ISO_W-1:0] first_iso_field_reg;
  reg [PRONGS_W-1:0] first_prongs_reg;
  reg [WCHARGE_W-1:0] first_charge_reg;
  reg [SUM_W-1:0] first_iso_reg;
  reg [PROD_W-1:0] first_product_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
      first_last_reg  <= 1'b0;
      first_head_reg  <= 1'b0;
    end else begin
      first_valid_reg <= issue;
      first_last_reg  <= issue_last;
      first_head_reg  <= s_rec_valid;
    end
  end

  always @(posedge clk) begin
    first_found_reg     <= found;
    first_eta_reg       <= eta;
    first_phi_reg       <= phi;
    first_mode_reg      <= mode;
    first_pt_reg        <= pt_field;
    first_saturated_reg <= pt_clamp;
    first_iso_field_reg <= iso_field;
    first_prongs_reg    <= prongs_field;
    first_charge_reg    <= charge_field;
    first_iso_reg       <= iso;
    first_product_reg   <= iso_product;
  end

  // Isolation compare and the word
  wire isolated = ({first_iso_reg, {REL_W{1'b0}}} <= first_product_reg);
  wire null_word = ~first_found_reg | flags_reg[ERROR_BIT];
  wire overflow_bit = overflow_reg & ~flags_reg[ERROR_BIT];

  wire [DATA_W-1:0] word;
  assign word[`BRM_TAU_WPT]       = first_pt_reg;
  assign word[`BRM_TAU_WETA]      = first_eta_reg;
  assign word[`BRM_TAU_WPHI]      = first_phi_reg;
  assign word[`BRM_TAU_WMODE]     = first_mode_reg;
  assign word[`BRM_TAU_WPRONGS]   = first_prongs_reg;
  assign word[`BRM_TAU_WCHARGE]   = first_charge_reg;
  assign word[`BRM_TAU_WISO]      = first_iso_field_reg;
  assign word[`BRM_TAU_WISOLATED] = isolated;
  assign word[`BRM_TAU_WSAT]      = first_saturated_reg;

  wire [USER_W-1:0] user = {
    {(USER_W - ID_W - FLAGS_W - 1) {1'b0}}, overflow_bit, flags_reg, id_reg
  };

  reg out_valid_reg;
  reg out_last_reg;
  reg [DATA_W-1:0] out_data_reg;
  reg [USER_W-1:0] out_user_reg;
  reg out_overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg    <= 1'b0;
      out_last_reg     <= 1'b0;
      out_data_reg     <= {DATA_W{1'b0}};
      out_user_reg     <= {USER_W{1'b0}};
      out_overflow_reg <= 1'b0;
    end else begin
      out_valid_reg    <= first_valid_reg;
      out_last_reg     <= first_last_reg;
      out_data_reg     <= (first_valid_reg & ~null_word) ? word : {DATA_W{1'b0}};
      out_user_reg     <= first_valid_reg ? user : {USER_W{1'b0}};
      out_overflow_reg <= first_valid_reg & first_head_reg & overflow_bit;
    end
  end

  assign m_axis_tau_tdata  = out_data_reg;
  assign m_axis_tau_tvalid = out_valid_reg;
  assign m_axis_tau_tlast  = out_last_reg;
  assign m_axis_tau_tuser  = out_user_reg;
  assign ev_tau_overflow   = out_overflow_reg;

endmodule
