`include "brm_defs.vh"

// Weight stage of one region pipeline. Each candidate gets a weight and a
// weighted pT (pt x weight + 4) >> 3, saturated to the wpt field. The weight is
// the constant 1.0 until the pile-up weight engine replaces the weight source.
// The stage latency is longer than the 20-cycle region period, so we take one
// holding copy late in the input window and move it to the output register at
// the fixed latency.
module brm_weight_slot (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                in_start,
    input  wire [                         5:0] in_tok,
    input  wire [ `BRM_N_CAND*`BRM_CAND_W-1:0] s_cand,
    output wire                                out_start,
    output wire [                         5:0] out_tok,
    output wire [`BRM_N_CAND*`BRM_WCAND_W-1:0] m_wcand
);

  localparam N_CAND = `BRM_N_CAND;
  localparam CAND_W = `BRM_CAND_W;
  localparam WCAND_W = `BRM_WCAND_W;
  localparam PT_W = `BRM_PT_W;
  localparam WEIGHT_W = `BRM_WEIGHT_W;
  localparam WPT_W = `BRM_WPT_W;
  localparam TOK_W = 1 + `BRM_CTX_W + 2;
  localparam LATENCY = `BRM_L_WEIGHT;
  localparam PRODUCT_W = PT_W + WEIGHT_W;
  localparam ROUND_SHIFT = 3;
  localparam [PRODUCT_W:0] ROUND_HALF = 4;
  localparam SCALED_W = PRODUCT_W + 1 - ROUND_SHIFT;

  // The input is read at cycles S+16 and S+17. A holding copy taken this late
  // is still intact at S+31, when the output register loads from it, because
  // the next region overwrites it only at S+37.
  localparam PRODUCT_CYCLE = 16;
  localparam HOLD_CYCLE = PRODUCT_CYCLE + 1;
  localparam OUT_CYCLE = LATENCY - 1;

  // start delay line, bit k high at S+1+k
  reg  [       OUT_CYCLE-1:0] delay_reg;
  reg  [       OUT_CYCLE-1:0] delay_next;
  reg                         out_start_reg;
  reg  [           TOK_W-1:0] tok_reg;
  reg  [           TOK_W-1:0] hold_tok_reg;
  reg  [           TOK_W-1:0] out_tok_reg;
  reg  [N_CAND*PRODUCT_W-1:0] product_reg;
  reg  [ N_CAND*WEIGHT_W-1:0] weight_reg;
  reg  [  N_CAND*WCAND_W-1:0] hold_reg;
  reg  [  N_CAND*WCAND_W-1:0] out_reg;
  wire [N_CAND*PRODUCT_W-1:0] product_next;
  wire [ N_CAND*WEIGHT_W-1:0] weight_next;
  wire [  N_CAND*WCAND_W-1:0] hold_next;

  wire                        product_load = delay_reg[PRODUCT_CYCLE-1];
  wire                        hold_load = delay_reg[HOLD_CYCLE-1];
  wire                        out_load = delay_reg[OUT_CYCLE-1];

  // start and token
  always @(*) begin
    delay_next = {delay_reg[OUT_CYCLE-2:0], in_start};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_reg     <= {OUT_CYCLE{1'b0}};
      out_start_reg <= 1'b0;
    end else begin
      delay_reg     <= delay_next;
      out_start_reg <= out_load;
    end
  end

  always @(posedge clk) begin
    if (in_start) begin
      tok_reg <= in_tok;
    end
    if (hold_load) begin
      hold_tok_reg <= tok_reg;
    end
    if (out_load) begin
      out_tok_reg <= hold_tok_reg;
    end
  end

  // per-candidate weight and weighted pT
  genvar i;
  generate
    for (i = 0; i < N_CAND; i = i + 1) begin : g_cand
      wire [CAND_W-1:0] cand = s_cand[CAND_W*i+:CAND_W];
      wire [PRODUCT_W-1:0] pt = {{WEIGHT_W{1'b0}}, cand[`BRM_CAND_PT]};
      wire [WEIGHT_W-1:0] weight = cand[`BRM_CAND_VALID] ? `BRM_WEIGHT_ONE : {WEIGHT_W{1'b0}};
      /* verilator lint_off UNUSEDSIGNAL */
      // low bits are dropped by the rounding shift
      wire [PRODUCT_W:0] rounded = {1'b0, product_reg[PRODUCT_W*i+:PRODUCT_W]} + ROUND_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SCALED_W-1:0] scaled = rounded[PRODUCT_W:ROUND_SHIFT];
      wire overflow = |scaled[SCALED_W-1:WPT_W];
      wire [WPT_W-1:0] wpt = overflow ? {WPT_W{1'b1}} : scaled[WPT_W-1:0];

      assign product_next[PRODUCT_W*i+:PRODUCT_W] = pt * {{PT_W{1'b0}}, weight};
      assign weight_next[WEIGHT_W*i+:WEIGHT_W] = weight;
      assign hold_next[WCAND_W*i+:WCAND_W] = {wpt, weight_reg[WEIGHT_W*i+:WEIGHT_W], cand};
    end
  endgenerate

  // product, holding copy, output
  always @(posedge clk) begin
    if (product_load) begin
      product_reg <= product_next;
      weight_reg  <= weight_next;
    end
    if (hold_load) begin
      hold_reg <= hold_next;
    end
    if (out_load) begin
      out_reg <= hold_reg;
    end
  end

  assign out_start = out_start_reg;
  assign out_tok   = out_tok_reg;
  assign m_wcand   = out_reg;

endmodule
