`include "brm_defs.vh"

// Pile-up weight engine of one region pipeline. Each of the 24 distance lanes
// holds one charged candidate, and the 16 neutrals are broadcast to all lanes
// one per cycle from the start cycle on. A carry-save tree sums the lane terms
// of each neutral and the back end turns the sum into a weight and a weighted
// pT. Charged candidates get weight 1.0 or 0 from their primary tag, and all
// 40 records move to the output register at the fixed latency.
module brm_pu_weight (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                in_start,
    input  wire [                         5:0] in_tok,
    input  wire [ `BRM_N_CAND*`BRM_CAND_W-1:0] s_cand,
    input  wire [              `BRM_CFG_W-1:0] cfg_bank0,
    input  wire [              `BRM_CFG_W-1:0] cfg_bank1,
    output wire                                out_start,
    output wire [                         5:0] out_tok,
    output wire [`BRM_N_CAND*`BRM_WCAND_W-1:0] m_wcand
);

  localparam N_CAND = `BRM_N_CAND;
  localparam N_TRK = `BRM_CAP_TRK;
  localparam N_NEUTRAL = `BRM_CAP_CLU;
  localparam CAND_W = `BRM_CAND_W;
  localparam WCAND_W = `BRM_WCAND_W;
  localparam CFG_W = `BRM_CFG_W;
  localparam PT_W = `BRM_PT_W;
  localparam ETA_W = `BRM_ETA_W;
  localparam LPHI_W = `BRM_LPHI_W;
  localparam CONE_W = `BRM_CONE_W;
  localparam SUM_W = `BRM_PU_SUM_W;
  localparam WEIGHT_W = `BRM_WEIGHT_W;
  localparam WPT_W = `BRM_WPT_W;
  localparam TOK_W = 6;
  localparam TOK_EPOCH = 5;
  localparam LATENCY = `BRM_L_WEIGHT;

  localparam INDEX_W = 4;
  localparam integer LAST_NEUTRAL_INT = N_NEUTRAL - 1;
  localparam [INDEX_W-1:0] LAST_NEUTRAL = LAST_NEUTRAL_INT[INDEX_W-1:0];
  localparam PT_SHIFT = 6;

  // A neutral issued at S + n meets the lanes in the issue cycle, spends seven
  // lane stages, three sum stages and six back-end stages, and its result is
  // written at the end of S + n + 15. The last one is in place at S + 31, the
  // cycle the output register loads.
  localparam LANE_DEPTH = 7;
  localparam SUM_DEPTH = 3;
  localparam TAG_DEPTH = LANE_DEPTH + SUM_DEPTH;
  localparam TAG_W = INDEX_W + PT_W + 1 + 2;
  localparam MANTISSA_CYCLE = 1;
  localparam HOLD_CYCLE = 19;
  localparam OUT_CYCLE = LATENCY - 1;

  // Start delay line, bit k high at S + 1 + k
  reg [OUT_CYCLE-1:0] delay_reg;
  reg out_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_reg     <= {OUT_CYCLE{1'b0}};
      out_start_reg <= 1'b0;
    end else begin
      delay_reg     <= {delay_reg[OUT_CYCLE-2:0], in_start};
      out_start_reg <= delay_reg[OUT_CYCLE-1];
    end
  end

  wire load_mantissa = delay_reg[MANTISSA_CYCLE-1];
  wire hold_load = delay_reg[HOLD_CYCLE-1];
  wire out_load = delay_reg[OUT_CYCLE-1];

  // Token and cone limits of the region's epoch, the only configuration
  // fields read at the start
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] cfg_in = in_tok[TOK_EPOCH] ? cfg_bank1 : cfg_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TOK_W-1:0] tok_reg;
  reg [TOK_W-1:0] hold_tok_reg;
  reg [TOK_W-1:0] out_tok_reg;
  reg [CONE_W-1:0] r0_reg;
  reg [CONE_W-1:0] rmin_reg;

  always @(posedge clk) begin
    if (in_start) begin
      tok_reg  <= in_tok;
      r0_reg   <= cfg_in[`BRM_CFG_PU_R0];
      rmin_reg <= cfg_in[`BRM_CFG_PU_RMIN];
    end
    if (hold_load) begin
      hold_tok_reg <= tok_reg;
    end
    if (out_load) begin
      out_tok_reg <= hold_tok_reg;
    end
  end

  // Neutral issue, the first one in the start cycle
  reg issue_busy_reg;
  reg [INDEX_W-1:0] issue_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_busy_reg  <= 1'b0;
      issue_index_reg <= {INDEX_W{1'b0}};
    end else if (in_start) begin
      issue_busy_reg  <= 1'b1;
      issue_index_reg <= {{(INDEX_W - 1) {1'b0}}, 1'b1};
    end else if (issue_busy_reg) begin
      issue_busy_reg  <= issue_index_reg != LAST_NEUTRAL;
      issue_index_reg <= issue_index_reg + 1'b1;
    end
  end

  wire issue_valid = in_start | issue_busy_reg;
  wire [INDEX_W-1:0] issue_index = in_start ? {INDEX_W{1'b0}} : issue_index_reg;
  wire [TOK_W-1:0] issue_tok = in_start ? in_tok : tok_reg;

  // Neutral fields
  wire [ETA_W-1:0] neutral_eta[0:N_NEUTRAL-1];
  wire [LPHI_W-1:0] neutral_lphi[0:N_NEUTRAL-1];
  wire [PT_W-1:0] neutral_pt[0:N_NEUTRAL-1];

  genvar i;
  generate
    for (i = 0; i < N_NEUTRAL; i = i + 1) begin : g_neutral_field
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CAND_W-1:0] cand = s_cand[CAND_W*(N_TRK+i)+:CAND_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign neutral_eta[i]  = cand[`BRM_CAND_ETA];
      assign neutral_lphi[i] = cand[`BRM_CAND_LPHI];
      assign neutral_pt[i]   = cand[`BRM_CAND_PT];
    end
  endgenerate

  wire [ETA_W-1:0] issue_eta = neutral_eta[issue_index];
  wire [LPHI_W-1:0] issue_lphi = neutral_lphi[issue_index];
  wire [PT_W-1:0] issue_pt = neutral_pt[issue_index];

  // Distance lanes
  wire [N_TRK*SUM_W-1:0] lane_term;

  generate
    for (i = 0; i < N_TRK; i = i + 1) begin : g_lane
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CAND_W-1:0] cand = s_cand[CAND_W*i+:CAND_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [2:0] cand_type = cand[`BRM_CAND_TYPE];
      wire charged = cand_type == `BRM_TYPE_CHARGED || cand_type == `BRM_TYPE_ELECTRON ||
          cand_type == `BRM_TYPE_MUON;
      wire active = cand[`BRM_CAND_VALID] && cand[`BRM_CAND_PRIMARY] && charged;

      brm_pu_lane u_lane (
          .clk          (clk),
          .load_square  (in_start),
          .load_mantissa(load_mantissa),
          .c_pt         (cand[`BRM_CAND_PT]),
          .c_active     (active),
          .c_eta        (cand[`BRM_CAND_ETA]),
          .c_lphi       (cand[`BRM_CAND_LPHI]),
          .n_eta        (issue_eta),
          .n_lphi       (issue_lphi),
          .rmin2        (rmin_reg),
          .r0_2         (r0_reg),
          .m_term       (lane_term[SUM_W*i+:SUM_W])
      );
    end
  endgenerate

  // Sum tree
  wire [SUM_W-1:0] sum;

  brm_pu_sum u_sum (
      .clk   (clk),
      .s_term(lane_term),
      .m_sum (sum)
  );

  // Tags of the neutrals in the lanes and the tree
  reg [TAG_DEPTH-1:0] tag_valid_reg;
  reg [TAG_W-1:0] tag_reg[0:TAG_DEPTH-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_reg <= {TAG_DEPTH{1'b0}};
    end else begin
      tag_valid_reg <= {tag_valid_reg[TAG_DEPTH-2:0], issue_valid};
    end
  end

  integer stage;

  always @(posedge clk) begin
    tag_reg[0] <= {issue_index, issue_pt, issue_tok[TOK_EPOCH], issue_tok[1:0]};
    for (stage = 1; stage < TAG_DEPTH; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  wire [TAG_W-1:0] sum_tag = tag_reg[TAG_DEPTH-1];

  // Log and weight
  wire result_valid;
  wire [INDEX_W-1:0] result_index;
  wire [WEIGHT_W-1:0] result_weight;
  wire [WPT_W-1:0] result_wpt;

  brm_pu_back u_back (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (tag_valid_reg[TAG_DEPTH-1]),
      .s_index  (sum_tag[TAG_W-1-:INDEX_W]),
      .s_pt     (sum_tag[TAG_W-INDEX_W-1-:PT_W]),
      .s_epoch  (sum_tag[2]),
      .s_band   (sum_tag[1:0]),
      .s_sum    (sum),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .m_valid  (result_valid),
      .m_index  (result_index),
      .m_weight (result_weight),
      .m_wpt    (result_wpt)
  );

  // Neutral results, one slot per neutral
  reg [WEIGHT_W-1:0] neutral_weight_reg[0:N_NEUTRAL-1];
  reg [WPT_W-1:0] neutral_wpt_reg[0:N_NEUTRAL-1];

  generate
    for (i = 0; i < N_NEUTRAL; i = i + 1) begin : g_result
      always @(posedge clk) begin
        if (result_valid && result_index == i) begin
          neutral_weight_reg[i] <= result_weight;
          neutral_wpt_reg[i]    <= result_wpt;
        end
      end
    end
  endgenerate

  // Holding copy of the candidates, taken in the last input cycle
  reg [N_CAND*CAND_W-1:0] hold_reg;

  always @(posedge clk) begin
    if (hold_load) begin
      hold_reg <= s_cand;
    end
  end

  // Weighted records
  wire [N_CAND*WCAND_W-1:0] out_next;

  generate
    for (i = 0; i < N_CAND; i = i + 1) begin : g_record
      wire [CAND_W-1:0] cand = hold_reg[CAND_W*i+:CAND_W];
      wire [2:0] cand_type = cand[`BRM_CAND_TYPE];
      reg [WEIGHT_W-1:0] weight;
      reg [WPT_W-1:0] wpt;

      if (i < N_TRK) begin : g_charged
        wire [PT_W-1:0] pt = cand[`BRM_CAND_PT];
        wire charged = cand_type == `BRM_TYPE_CHARGED || cand_type == `BRM_TYPE_ELECTRON ||
            cand_type == `BRM_TYPE_MUON;
        wire primary = cand[`BRM_CAND_VALID] && cand[`BRM_CAND_PRIMARY] && charged;

        always @(*) begin
          weight = primary ? `BRM_WEIGHT_ONE : {WEIGHT_W{1'b0}};
          wpt    = primary ? {pt, {PT_SHIFT{1'b0}}} : {WPT_W{1'b0}};
        end
      end else begin : g_neutral
        wire neutral = cand[`BRM_CAND_VALID] &&
            (cand_type == `BRM_TYPE_NEUTRAL || cand_type == `BRM_TYPE_PHOTON);

        always @(*) begin
          weight = neutral ? neutral_weight_reg[i-N_TRK] : {WEIGHT_W{1'b0}};
          wpt    = neutral ? neutral_wpt_reg[i-N_TRK] : {WPT_W{1'b0}};
        end
      end

      assign out_next[WCAND_W*i+:WCAND_W] = {wpt, weight, cand};
    end
  endgenerate

  // Output register
  reg [N_CAND*WCAND_W-1:0] out_reg;

  always @(posedge clk) begin
    if (out_load) begin
      out_reg <= out_next;
    end
  end

  assign out_start = out_start_reg;
  assign out_tok   = out_tok_reg;
  assign m_wcand   = out_reg;

endmodule
