`include "brm_defs.vh"

// Top-16 bitonic sorter of one region. Keys are {wpt, inverted candidate
// index} on 64 places, zero for a candidate that is not eligible, so ties go to
// the lower index and the index can be read back from the key. Two network
// layers are applied per cycle: four groups of 16 are sorted, two half-cleaners
// each keep the top 16 of a pair and the merges between them leave the top 16
// in descending order. The records are fetched by index in the last cycle of
// the input window.
module brm_sorter (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    in_start,
    input  wire [                             5:0] in_tok,
    input  wire [    `BRM_N_CAND*`BRM_WCAND_W-1:0] s_wcand,
    output wire                                    out_start,
    output wire [                             5:0] out_tok,
    output wire [`BRM_N_OUT_CAND*`BRM_WCAND_W-1:0] m_rank,
    output wire [             `BRM_N_OUT_CAND-1:0] m_rank_valid
);

  localparam N_CAND = `BRM_N_CAND;
  localparam N_OUT = `BRM_N_OUT_CAND;
  localparam WCAND_W = `BRM_WCAND_W;
  localparam WPT_W = `BRM_WPT_W;
  localparam TOK_W = 1 + `BRM_CTX_W + 2;
  localparam INDEX_W = 6;
  localparam KEY_W = WPT_W + INDEX_W;
  localparam PLACES = 1 << INDEX_W;
  localparam GROUP = 16;
  localparam LATENCY = `BRM_L_SORT;
  localparam N_STAGES = 10;
  localparam FETCH_CYCLE = LATENCY - 1;

  // start delay line, bit k high at S+1+k
  reg  [FETCH_CYCLE-1:0] delay_reg;
  reg  [FETCH_CYCLE-1:0] delay_next;
  reg                    out_start_reg;
  reg  [      TOK_W-1:0] tok_reg;
  reg  [      TOK_W-1:0] out_tok_reg;
  wire                   fetch_load = delay_reg[FETCH_CYCLE-1];

  always @(*) begin
    delay_next = {delay_reg[FETCH_CYCLE-2:0], in_start};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_reg     <= {FETCH_CYCLE{1'b0}};
      out_start_reg <= 1'b0;
    end else begin
      delay_reg     <= delay_next;
      out_start_reg <= fetch_load;
    end
  end

  always @(posedge clk) begin
    if (in_start) begin
      tok_reg <= in_tok;
    end
    if (fetch_load) begin
      out_tok_reg <= tok_reg;
    end
  end

  // keys
  reg  [PLACES*KEY_W-1:0] key_reg;
  wire [PLACES*KEY_W-1:0] key_next;

  genvar i;
  generate
    for (i = 0; i < PLACES; i = i + 1) begin : g_key
      if (i < N_CAND) begin : g_cand
        /* verilator lint_off UNUSEDSIGNAL */
        // the key uses three fields, the rest is fetched by index
        wire [WCAND_W-1:0] wcand = s_wcand[WCAND_W*i+:WCAND_W];
        /* verilator lint_on UNUSEDSIGNAL */
        wire [WPT_W-1:0] wpt = wcand[`BRM_WCAND_WPT];
        wire eligible = wcand[`BRM_CAND_VALID] && wcand[`BRM_CAND_CORE] && (wpt != {WPT_W{1'b0}});
        wire [INDEX_W-1:0] index = i;

        assign key_next[KEY_W*i+:KEY_W] = eligible ? {wpt, ~index} : {KEY_W{1'b0}};
      end else begin : g_empty
        assign key_next[KEY_W*i+:KEY_W] = {KEY_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (in_start) begin
      key_reg <= key_next;
    end
  end

  // groups of 16, alternately descending and ascending
  wire [PLACES*KEY_W-1:0] sort_a1;
  wire [PLACES*KEY_W-1:0] sort_a2;
  wire [PLACES*KEY_W-1:0] sort_b1;
  wire [PLACES*KEY_W-1:0] sort_b2;
  wire [PLACES*KEY_W-1:0] sort_c1;
  wire [PLACES*KEY_W-1:0] sort_c2;
  wire [PLACES*KEY_W-1:0] sort_d1;
  wire [PLACES*KEY_W-1:0] sort_d2;
  wire [PLACES*KEY_W-1:0] sort_e1;
  wire [PLACES*KEY_W-1:0] sort_e2;
  reg  [PLACES*KEY_W-1:0] stage1_reg;
  reg  [PLACES*KEY_W-1:0] stage2_reg;
  reg  [PLACES*KEY_W-1:0] stage3_reg;
  reg  [PLACES*KEY_W-1:0] stage4_reg;
  reg  [PLACES*KEY_W-1:0] stage5_reg;

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (2),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_a1 (
      .s_key(key_reg),
      .m_key(sort_a1)
  );

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (4),
      .DIST  (2),
      .KEY_W (KEY_W)
  ) u_layer_a2 (
      .s_key(sort_a1),
      .m_key(sort_a2)
  );

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (4),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_b1 (
      .s_key(stage1_reg),
      .m_key(sort_b1)
  );

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (8),
      .DIST  (4),
      .KEY_W (KEY_W)
  ) u_layer_b2 (
      .s_key(sort_b1),
      .m_key(sort_b2)
  );

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (8),
      .DIST  (2),
      .KEY_W (KEY_W)
  ) u_layer_c1 (
      .s_key(stage2_reg),
      .m_key(sort_c1)
  );

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (8),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_c2 (
      .s_key(sort_c1),
      .m_key(sort_c2)
  );

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (GROUP),
      .DIST  (8),
      .KEY_W (KEY_W)
  ) u_layer_d1 (
      .s_key(stage3_reg),
      .m_key(sort_d1)
  );

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (GROUP),
      .DIST  (4),
      .KEY_W (KEY_W)
  ) u_layer_d2 (
      .s_key(sort_d1),
      .m_key(sort_d2)
  );

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (GROUP),
      .DIST  (2),
      .KEY_W (KEY_W)
  ) u_layer_e1 (
      .s_key(stage4_reg),
      .m_key(sort_e1)
  );

  brm_sort_layer #(
      .PLACES(PLACES),
      .BLOCK (GROUP),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_e2 (
      .s_key(sort_e1),
      .m_key(sort_e2)
  );

  // top 16 of each pair of groups, merged to one descending and one ascending run
  localparam PAIR_PLACES = PLACES / 2;
  localparam TOP_PLACES = GROUP;

  wire [PAIR_PLACES*KEY_W-1:0] clean_f;
  wire [PAIR_PLACES*KEY_W-1:0] sort_f2;
  wire [PAIR_PLACES*KEY_W-1:0] sort_g1;
  wire [PAIR_PLACES*KEY_W-1:0] sort_g2;
  wire [PAIR_PLACES*KEY_W-1:0] sort_h1;
  reg  [PAIR_PLACES*KEY_W-1:0] stage6_reg;
  reg  [PAIR_PLACES*KEY_W-1:0] stage7_reg;

  generate
    for (i = 0; i < PAIR_PLACES; i = i + 1) begin : g_clean_f
      localparam FIRST = 2 * GROUP * (i / GROUP) + (i % GROUP);
      localparam SECOND = FIRST + GROUP;
      wire [KEY_W-1:0] first_key = stage5_reg[KEY_W*FIRST+:KEY_W];
      wire [KEY_W-1:0] second_key = stage5_reg[KEY_W*SECOND+:KEY_W];

      assign clean_f[KEY_W*i+:KEY_W] = (second_key > first_key) ? second_key : first_key;
    end
  endgenerate

  brm_sort_layer #(
      .PLACES(PAIR_PLACES),
      .BLOCK (GROUP),
      .DIST  (8),
      .KEY_W (KEY_W)
  ) u_layer_f2 (
      .s_key(clean_f),
      .m_key(sort_f2)
  );

  brm_sort_layer #(
      .PLACES(PAIR_PLACES),
      .BLOCK (GROUP),
      .DIST  (4),
      .KEY_W (KEY_W)
  ) u_layer_g1 (
      .s_key(stage6_reg),
      .m_key(sort_g1)
  );

  brm_sort_layer #(
      .PLACES(PAIR_PLACES),
      .BLOCK (GROUP),
      .DIST  (2),
      .KEY_W (KEY_W)
  ) u_layer_g2 (
      .s_key(sort_g1),
      .m_key(sort_g2)
  );

  brm_sort_layer #(
      .PLACES(PAIR_PLACES),
      .BLOCK (GROUP),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_h1 (
      .s_key(stage7_reg),
      .m_key(sort_h1)
  );

  // top 16 of the two runs, merged descending
  wire [TOP_PLACES*KEY_W-1:0] clean_h;
  wire [TOP_PLACES*KEY_W-1:0] sort_i1;
  wire [TOP_PLACES*KEY_W-1:0] sort_i2;
  wire [TOP_PLACES*KEY_W-1:0] sort_j1;
  wire [TOP_PLACES*KEY_W-1:0] sort_j2;
  reg  [TOP_PLACES*KEY_W-1:0] stage8_reg;
  reg  [TOP_PLACES*KEY_W-1:0] stage9_reg;
  reg  [TOP_PLACES*KEY_W-1:0] stage10_reg;

  generate
    for (i = 0; i < TOP_PLACES; i = i + 1) begin : g_clean_h
      wire [KEY_W-1:0] first_key = sort_h1[KEY_W*i+:KEY_W];
      wire [KEY_W-1:0] second_key = sort_h1[KEY_W*(i+GROUP)+:KEY_W];

      assign clean_h[KEY_W*i+:KEY_W] = (second_key > first_key) ? second_key : first_key;
    end
  endgenerate

  brm_sort_layer #(
      .PLACES(TOP_PLACES),
      .BLOCK (GROUP),
      .DIST  (8),
      .KEY_W (KEY_W)
  ) u_layer_i1 (
      .s_key(stage8_reg),
      .m_key(sort_i1)
  );

  brm_sort_layer #(
      .PLACES(TOP_PLACES),
      .BLOCK (GROUP),
      .DIST  (4),
      .KEY_W (KEY_W)
  ) u_layer_i2 (
      .s_key(sort_i1),
      .m_key(sort_i2)
  );

  brm_sort_layer #(
      .PLACES(TOP_PLACES),
      .BLOCK (GROUP),
      .DIST  (2),
      .KEY_W (KEY_W)
  ) u_layer_j1 (
      .s_key(stage9_reg),
      .m_key(sort_j1)
  );

  brm_sort_layer #(
      .PLACES(TOP_PLACES),
      .BLOCK (GROUP),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_j2 (
      .s_key(sort_j1),
      .m_key(sort_j2)
  );

  // network pipeline, stage k loads at S+k
  always @(posedge clk) begin
    if (delay_reg[0]) begin
      stage1_reg <= sort_a2;
    end
    if (delay_reg[1]) begin
      stage2_reg <= sort_b2;
    end
    if (delay_reg[2]) begin
      stage3_reg <= sort_c2;
    end
    if (delay_reg[3]) begin
      stage4_reg <= sort_d2;
    end
    if (delay_reg[4]) begin
      stage5_reg <= sort_e2;
    end
    if (delay_reg[5]) begin
      stage6_reg <= sort_f2;
    end
    if (delay_reg[6]) begin
      stage7_reg <= sort_g2;
    end
    if (delay_reg[7]) begin
      stage8_reg <= clean_h;
    end
    if (delay_reg[8]) begin
      stage9_reg <= sort_i2;
    end
    if (delay_reg[N_STAGES-1]) begin
      stage10_reg <= sort_j2;
    end
  end

  // record fetch by index
  wire [WCAND_W-1:0] record_table[0:PLACES-1];
  wire [N_OUT*WCAND_W-1:0] rank_next;
  wire [N_OUT-1:0] rank_valid_next;
  reg [N_OUT*WCAND_W-1:0] rank_reg;
  reg [N_OUT-1:0] rank_valid_reg;

  generate
    for (i = 0; i < PLACES; i = i + 1) begin : g_record
      if (i < N_CAND) begin : g_cand
        assign record_table[i] = s_wcand[WCAND_W*i+:WCAND_W];
      end else begin : g_empty
        assign record_table[i] = {WCAND_W{1'b0}};
      end
    end

    for (i = 0; i < N_OUT; i = i + 1) begin : g_fetch
      wire [KEY_W-1:0] key = stage10_reg[KEY_W*i+:KEY_W];
      wire [INDEX_W-1:0] index = ~key[INDEX_W-1:0];
      wire valid = key[KEY_W-1:INDEX_W] != {WPT_W{1'b0}};

      assign rank_next[WCAND_W*i+:WCAND_W] = valid ? record_table[index] : {WCAND_W{1'b0}};
      assign rank_valid_next[i] = valid;
    end
  endgenerate

  always @(posedge clk) begin
    if (fetch_load) begin
      rank_reg       <= rank_next;
      rank_valid_reg <= rank_valid_next;
    end
  end

  assign out_start    = out_start_reg;
  assign out_tok      = out_tok_reg;
  assign m_rank       = rank_reg;
  assign m_rank_valid = rank_valid_reg;

endmodule
