`include "brm_defs.vh"
`include "brm_pu_tables.vh"

// Log and weight back end of the pile-up weight engine, one neutral a cycle in
// six stages, the last registered in the engine's result slots. We normalize
// the sum, interpolate its log from the constant table, place alpha against the
// band's origin and interpolate the two weight table entries around it into the
// weight that scales pT. Index, pT, epoch and band of the neutral ride along.
module brm_pu_back (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_valid,
    input  wire [              3:0] s_index,
    input  wire [    `BRM_PT_W-1:0] s_pt,
    input  wire                     s_epoch,
    input  wire [              1:0] s_band,
    input  wire [`BRM_PU_SUM_W-1:0] s_sum,
    // Only the origins and weight tables are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `BRM_CFG_W-1:0] cfg_bank0,
    input  wire [   `BRM_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     m_valid,
    output wire [              3:0] m_index,
    output wire [`BRM_WEIGHT_W-1:0] m_weight,
    output wire [   `BRM_WPT_W-1:0] m_wpt
);

  localparam PT_W = `BRM_PT_W;
  localparam SUM_W = `BRM_PU_SUM_W;
  localparam ALPHA_W = `BRM_ALPHA_W;
  localparam WT_W = `BRM_PU_WT_W;
  localparam WT_N = `BRM_PU_WT_N;
  localparam WEIGHT_W = `BRM_WEIGHT_W;
  localparam WPT_W = `BRM_WPT_W;
  localparam ALPHA0_LSB = `BRM_CFG_ALPHA0_LSB;
  localparam WT_LSB = `BRM_CFG_WT_LSB;
  localparam INDEX_W = 4;
  localparam DEPTH = 5;
  localparam TAG_W = INDEX_W + PT_W + 1 + 2;

  localparam LEAD_W = 6;
  localparam N_LEAD = SUM_W;
  localparam LOG_INDEX_W = 6;
  localparam LOG_FRAC_W = 10;
  localparam LOG_W = 16;
  localparam LOG_STEP_W = 10;
  localparam LOG_ACC_W = LOG_W + LOG_FRAC_W;
  localparam [LOG_FRAC_W-1:0] LOG_ROUND = 10'h200;
  // alpha before its final shift: (b - 24) * round(2^20 ln 2) + 16 * lnm + 32
  localparam BASE_W = 27;
  localparam LN2 = 726817;
  localparam LEAD_BIAS = 24;
  localparam ALPHA_SHIFT = 6;
  localparam U_W = BASE_W - ALPHA_SHIFT;
  localparam T_W = 5;
  localparam F_W = 13;
  localparam INTERP_W = WT_W + F_W;
  localparam [F_W:0] F_ONE = 14'h2000;
  localparam [INTERP_W-1:0] INTERP_ROUND = 4096;
  localparam PROD_W = PT_W + WT_W + 1;
  localparam [PROD_W-1:0] WPT_ROUND = 256;
  localparam WPT_SHIFT = 9;
  localparam [WT_W:0] WEIGHT_ROUND = 32;
  localparam WEIGHT_SHIFT = 6;

  localparam N_ENTRIES = 1 << LOG_INDEX_W;
  localparam N_BANDS = `BRM_N_BANDS;
  localparam BAND_SLOTS = 4;
  localparam [N_ENTRIES*LOG_W-1:0] LOG_BASE = `BRM_PU_LOG_BASE;
  localparam [N_ENTRIES*LOG_STEP_W-1:0] LOG_STEP = `BRM_PU_LOG_STEP;

  // (b - 24) * round(2^20 ln 2) + 32 for every leading-one position b
  function [N_LEAD*BASE_W-1:0] octave_table;
    input integer count;
    integer b;
    // The table keeps the low 27 bits of each entry
    /* verilator lint_off UNUSEDSIGNAL */
    integer value;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      octave_table = {(N_LEAD * BASE_W) {1'b0}};
      for (b = 0; b < count; b = b + 1) begin
        value = (b - LEAD_BIAS) * LN2 + 32;
        octave_table[BASE_W*b+:BASE_W] = value[BASE_W-1:0];
      end
    end
  endfunction

  localparam [N_LEAD*BASE_W-1:0] OCTAVE = octave_table(N_LEAD);

  // Tags
  reg [DEPTH-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:DEPTH-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEPTH-2:0], s_valid};
    end
  end

  integer stage;

  always @(posedge clk) begin
    tag_reg[0] <= {s_index, s_pt, s_epoch, s_band};
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  // Constant tables and both banks' origins and weight tables as arrays. Band
  // slot 3 does not exist and reads zero.
  wire [LOG_W-1:0] log_base_table[0:N_ENTRIES-1];
  wire [LOG_STEP_W-1:0] log_step_table[0:N_ENTRIES-1];
  wire [BASE_W-1:0] octave_table_entry[0:N_LEAD-1];
  wire [ALPHA_W-1:0] alpha0_table[0:2*BAND_SLOTS-1];
  wire [WT_W-1:0] weight_table[0:2*BAND_SLOTS*WT_N-1];

  genvar entry;
  generate
    for (entry = 0; entry < N_ENTRIES; entry = entry + 1) begin : g_log_table
      assign log_base_table[entry] = LOG_BASE[LOG_W*entry+:LOG_W];
      assign log_step_table[entry] = LOG_STEP[LOG_STEP_W*entry+:LOG_STEP_W];
    end
    for (entry = 0; entry < N_LEAD; entry = entry + 1) begin : g_octave_table
      assign octave_table_entry[entry] = OCTAVE[BASE_W*entry+:BASE_W];
    end
    for (entry = 0; entry < 2 * BAND_SLOTS; entry = entry + 1) begin : g_alpha0_table
      localparam BANK = entry / BAND_SLOTS;
      localparam BAND = entry % BAND_SLOTS;
      if (BAND < N_BANDS && BANK == 0) begin : g_bank0
        assign alpha0_table[entry] = cfg_bank0[ALPHA0_LSB+ALPHA_W*BAND+:ALPHA_W];
      end else if (BAND < N_BANDS) begin : g_bank1
        assign alpha0_table[entry] = cfg_bank1[ALPHA0_LSB+ALPHA_W*BAND+:ALPHA_W];
      end else begin : g_none
        assign alpha0_table[entry] = {ALPHA_W{1'b0}};
      end
    end
    for (entry = 0; entry < 2 * BAND_SLOTS * WT_N; entry = entry + 1) begin : g_weight_table
      localparam BANK = entry / (BAND_SLOTS * WT_N);
      localparam BAND = (entry / WT_N) % BAND_SLOTS;
      localparam STEP = entry % WT_N;
      if (BAND < N_BANDS && BANK == 0) begin : g_bank0
        assign weight_table[entry] = cfg_bank0[WT_LSB+WT_W*(WT_N*BAND+STEP)+:WT_W];
      end else if (BAND < N_BANDS) begin : g_bank1
        assign weight_table[entry] = cfg_bank1[WT_LSB+WT_W*(WT_N*BAND+STEP)+:WT_W];
      end else begin : g_none
        assign weight_table[entry] = {WT_W{1'b0}};
      end
    end
  endgenerate

  // Normalized sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] sum_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LEAD_W-1:0] sum_lead;
  reg [LOG_INDEX_W+LOG_FRAC_W-1:0] mant_reg;
  reg [LEAD_W-1:0] lead_reg;
  reg zero_reg;

  brm_pu_normalize #(
      .W    (SUM_W),
      .POS_W(LEAD_W)
  ) u_sum_norm (
      .value (s_sum),
      .m_norm(sum_norm),
      .m_lead(sum_lead)
  );

  always @(posedge clk) begin
    mant_reg <= sum_norm[SUM_W-2-:LOG_INDEX_W+LOG_FRAC_W];
    lead_reg <= sum_lead;
    zero_reg <= s_sum == {SUM_W{1'b0}};
  end

  // Log of the mantissa and the octave term less the band origin
  wire [LOG_INDEX_W-1:0] log_index = mant_reg[LOG_INDEX_W+LOG_FRAC_W-1:LOG_FRAC_W];
  wire [LOG_FRAC_W-1:0] log_frac = mant_reg[LOG_FRAC_W-1:0];
  wire [LOG_W-1:0] log_base = log_base_table[log_index];
  wire [LOG_STEP_W-1:0] log_step = log_step_table[log_index];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOG_ACC_W-1:0] log_acc = {log_base, LOG_ROUND} +
      {{(LOG_ACC_W - LOG_STEP_W) {1'b0}}, log_step} * {{(LOG_ACC_W - LOG_FRAC_W) {1'b0}}, log_frac};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ALPHA_W-1:0] alpha0 = alpha0_table[tag_reg[0][2:0]];
  wire [BASE_W-1:0] octave = octave_table_entry[lead_reg];
  wire [BASE_W-1:0] alpha0_scaled = {
    {(BASE_W - ALPHA_W - ALPHA_SHIFT) {alpha0[ALPHA_W-1]}}, alpha0, {ALPHA_SHIFT{1'b0}}
  };
  reg [LOG_W-1:0] lnm_reg;
  reg [BASE_W-1:0] base_reg;
  reg zero_log_reg;

  always @(posedge clk) begin
    lnm_reg      <= log_acc[LOG_ACC_W-1:LOG_FRAC_W];
    base_reg     <= octave - alpha0_scaled;
    zero_log_reg <= zero_reg;
  end

  // u = alpha - ALPHA0 and the table position. Below the origin or without a
  // neighbour we take entry 0, past the last step entry 31, both with f = 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BASE_W-1:0] u_full = base_reg + {{(BASE_W - LOG_W - 4) {1'b0}}, lnm_reg, 4'b0000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [U_W-1:0] u = u_full[BASE_W-1:ALPHA_SHIFT];
  wire below = zero_log_reg || u[U_W-1];
  wire beyond = !u[U_W-1] && (|u[U_W-2:F_W+T_W] || &u[F_W+T_W-1:F_W]);
  reg [T_W-1:0] t_reg;
  reg [F_W-1:0] f_reg;

  always @(posedge clk) begin
    if (below) begin
      t_reg <= {T_W{1'b0}};
      f_reg <= {F_W{1'b0}};
    end else if (beyond) begin
      t_reg <= {T_W{1'b1}};
      f_reg <= {F_W{1'b0}};
    end else begin
      t_reg <= u[F_W+T_W-1:F_W];
      f_reg <= u[F_W-1:0];
    end
  end

  // Weight table pair. With f = 0 the upper entry has no effect, so t + 1
  // may wrap.
  wire [2:0] table_select = tag_reg[2][2:0];
  wire [T_W-1:0] t_next = t_reg + 1'b1;
  wire [WT_W-1:0] w_low = weight_table[{table_select, t_reg}];
  wire [WT_W-1:0] w_high = weight_table[{table_select, t_next}];
  reg [WT_W-1:0] w_low_reg;
  reg [WT_W-1:0] w_high_reg;
  reg [F_W:0] f_low_reg;
  reg [F_W-1:0] f_high_reg;

  always @(posedge clk) begin
    w_low_reg  <= w_low;
    w_high_reg <= w_high;
    f_low_reg  <= F_ONE - {1'b0, f_reg};
    f_high_reg <= f_reg;
  end

  // Interpolation, W[t] + (((W[t+1] - W[t]) * f + 4096) >> 13) written as
  // (W[t] * (8192 - f) + W[t+1] * f + 4096) >> 13
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INTERP_W-1:0] interp =
      {{(INTERP_W - WT_W) {1'b0}}, w_low_reg} * {{(INTERP_W - F_W - 1) {1'b0}}, f_low_reg} +
      {{(INTERP_W - WT_W) {1'b0}}, w_high_reg} * {{(INTERP_W - F_W) {1'b0}}, f_high_reg} +
      INTERP_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WT_W-1:0] w_reg;

  always @(posedge clk) begin
    w_reg <= interp[INTERP_W-1:F_W];
  end

  // Weighted pT and the weight field, both saturated
  wire [PT_W-1:0] pt = tag_reg[DEPTH-1][TAG_W-INDEX_W-1-:PT_W];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] prod = {{(PROD_W - PT_W) {1'b0}}, pt} * {{(PROD_W - WT_W) {1'b0}}, w_reg} +
      WPT_ROUND;
  wire [WT_W:0] weight_sum = {1'b0, w_reg} + WEIGHT_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PROD_W-WPT_SHIFT-1:0] wpt = prod[PROD_W-1:WPT_SHIFT];
  wire [WT_W-WEIGHT_SHIFT:0] weight = weight_sum[WT_W:WEIGHT_SHIFT];

  assign m_valid  = valid_reg[DEPTH-1];
  assign m_index  = tag_reg[DEPTH-1][TAG_W-1-:INDEX_W];
  assign m_wpt    = |wpt[PROD_W-WPT_SHIFT-1:WPT_W] ? {WPT_W{1'b1}} : wpt[WPT_W-1:0];
  assign m_weight = |weight[WT_W-WEIGHT_SHIFT:WEIGHT_W] ? {WEIGHT_W{1'b1}} : weight[WEIGHT_W-1:0];

endmodule
