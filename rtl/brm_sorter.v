`include "brm_defs.vh"

// Top-16 bitonic sorter of one region. Keys are {wpt, inverted candidate
// index}, zero for a candidate that is not eligible, so ties go to the lower
// index and the index can be read back from the key. One pipelined sort of 16
// takes the three groups of 16 in turn, and its last four layers (a bitonic
// merge) also merge the half-cleaned groups 0 and 1, then that result with
// group 2, to leave the top 16. The records are then fetched by index, two a
// cycle, over the last eight cycles of the input window.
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
  localparam GROUP_KEYS_W = GROUP * KEY_W;
  localparam LATENCY = `BRM_L_SORT;
  localparam FETCH_LANES = 2;
  localparam STAGED = N_OUT - FETCH_LANES;
  localparam TAG_W = 1 + INDEX_W;

  // Schedule, in cycles after the start. Group 0 enters the sort at S and
  // leaves it sorted at S+5. Each merge pass enters the merge layers when its
  // second run is sorted and no group is passing there, and the top 16 are out
  // at S+11, which leaves eight fetch cycles.
  localparam GROUP1_CYCLE = 1;
  localparam GROUP2_CYCLE = 4;
  localparam SORT_STAGES = 5;
  localparam MERGE_STAGES = 2;
  localparam MERGE1_CYCLE = GROUP1_CYCLE + SORT_STAGES;
  localparam MERGE2_CYCLE = GROUP2_CYCLE + SORT_STAGES;
  localparam RESULT_CYCLE = MERGE2_CYCLE + MERGE_STAGES;
  localparam FETCH_LOAD_CYCLE = LATENCY - 1;

  // Start delay line, bit k high at S+1+k
  reg  [FETCH_LOAD_CYCLE-1:0] delay_reg;
  reg  [FETCH_LOAD_CYCLE-1:0] delay_next;
  reg                         out_start_reg;
  reg  [           TOK_W-1:0] tok_reg;
  reg  [           TOK_W-1:0] out_tok_reg;
  wire                        group1_enter = delay_reg[GROUP1_CYCLE-1];
  wire                        group2_enter = delay_reg[GROUP2_CYCLE-1];
  wire                        merge_pass = delay_reg[MERGE1_CYCLE-1] || delay_reg[MERGE2_CYCLE-1];
  wire                        result_load = delay_reg[RESULT_CYCLE-1];
  wire                        fetch_load = delay_reg[FETCH_LOAD_CYCLE-1];

  always @(*) begin
    delay_next = {delay_reg[FETCH_LOAD_CYCLE-2:0], in_start};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_reg     <= {FETCH_LOAD_CYCLE{1'b0}};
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

  // Keys
  wire [KEY_W-1:0] cand_key[0:N_CAND-1];

  genvar i;
  generate
    for (i = 0; i < N_CAND; i = i + 1) begin : g_key
      /* verilator lint_off UNUSEDSIGNAL */
      // The key uses three fields, the rest is fetched by index
      wire [WCAND_W-1:0] wcand = s_wcand[WCAND_W*i+:WCAND_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WPT_W-1:0] wpt = wcand[`BRM_WCAND_WPT];
      wire eligible = wcand[`BRM_CAND_VALID] && wcand[`BRM_CAND_CORE] && (wpt != {WPT_W{1'b0}});
      wire [INDEX_W-1:0] index = i;

      assign cand_key[i] = eligible ? {wpt, ~index} : {KEY_W{1'b0}};
    end
  endgenerate

  // One group of 16 a cycle
  wire [GROUP_KEYS_W-1:0] group_key;

  generate
    for (i = 0; i < GROUP; i = i + 1) begin : g_group_key
      wire [KEY_W-1:0] key2;

      if (2 * GROUP + i < N_CAND) begin : g_third
        assign key2 = cand_key[2*GROUP+i];
      end else begin : g_empty
        assign key2 = {KEY_W{1'b0}};
      end

      assign group_key[KEY_W*i+:KEY_W] = group2_enter ? key2 : group1_enter ? cand_key[GROUP+i] : cand_key[i];
    end
  endgenerate

  // Sort of 16, descending, two layers a stage
  wire [GROUP_KEYS_W-1:0] sort_a1;
  wire [GROUP_KEYS_W-1:0] sort_a2;
  wire [GROUP_KEYS_W-1:0] sort_b1;
  wire [GROUP_KEYS_W-1:0] sort_b2;
  wire [GROUP_KEYS_W-1:0] sort_c1;
  wire [GROUP_KEYS_W-1:0] sort_c2;
  wire [GROUP_KEYS_W-1:0] sort_d1;
  wire [GROUP_KEYS_W-1:0] sort_d2;
  wire [GROUP_KEYS_W-1:0] sort_e1;
  wire [GROUP_KEYS_W-1:0] sort_e2;
  reg  [GROUP_KEYS_W-1:0] sort1_reg;
  reg  [GROUP_KEYS_W-1:0] sort2_reg;
  reg  [GROUP_KEYS_W-1:0] sort3_reg;
  reg  [GROUP_KEYS_W-1:0] sort4_reg;
  reg  [GROUP_KEYS_W-1:0] sort5_reg;
  reg  [GROUP_KEYS_W-1:0] held_reg;
  wire [GROUP_KEYS_W-1:0] merge_clean;
  wire [GROUP_KEYS_W-1:0] merge_in = merge_pass ? merge_clean : sort3_reg;

  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (2),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_a1 (
      .s_key(group_key),
      .m_key(sort_a1)
  );

  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (4),
      .DIST  (2),
      .KEY_W (KEY_W)
  ) u_layer_a2 (
      .s_key(sort_a1),
      .m_key(sort_a2)
  );

  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (4),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_b1 (
      .s_key(sort1_reg),
      .m_key(sort_b1)
  );

  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (8),
      .DIST  (4),
      .KEY_W (KEY_W)
  ) u_layer_b2 (
      .s_key(sort_b1),
      .m_key(sort_b2)
  );

  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (8),
      .DIST  (2),
      .KEY_W (KEY_W)
  ) u_layer_c1 (
      .s_key(sort2_reg),
      .m_key(sort_c1)
  );

  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (8),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_c2 (
      .s_key(sort_c1),
      .m_key(sort_c2)
  );

  // Half-cleaner of the held run and the run just sorted. The second is read
  // in reverse, which makes the pair one bitonic run.
  generate
    for (i = 0; i < GROUP; i = i + 1) begin : g_clean
      wire [KEY_W-1:0] upper_key = held_reg[KEY_W*i+:KEY_W];
      wire [KEY_W-1:0] lower_key = sort5_reg[KEY_W*(GROUP-1-i)+:KEY_W];

      assign merge_clean[KEY_W*i+:KEY_W] = (lower_key > upper_key) ? lower_key : upper_key;
    end
  endgenerate

  // Bitonic merge of 16, shared by the sort and the merge passes
  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (GROUP),
      .DIST  (8),
      .KEY_W (KEY_W)
  ) u_layer_d1 (
      .s_key(merge_in),
      .m_key(sort_d1)
  );

  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (GROUP),
      .DIST  (4),
      .KEY_W (KEY_W)
  ) u_layer_d2 (
      .s_key(sort_d1),
      .m_key(sort_d2)
  );

  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (GROUP),
      .DIST  (2),
      .KEY_W (KEY_W)
  ) u_layer_e1 (
      .s_key(sort4_reg),
      .m_key(sort_e1)
  );

  brm_sort_layer #(
      .PLACES(GROUP),
      .BLOCK (GROUP),
      .DIST  (1),
      .KEY_W (KEY_W)
  ) u_layer_e2 (
      .s_key(sort_e1),
      .m_key(sort_e2)
  );

  // The sort registers load every cycle. Only the cycles of the schedule
  // above carry a region, so no enable is needed.
  always @(posedge clk) begin
    sort1_reg <= sort_a2;
    sort2_reg <= sort_b2;
    sort3_reg <= sort_c2;
    sort4_reg <= sort_d2;
    sort5_reg <= sort_e2;
    held_reg  <= sort5_reg;
  end

  // Fetch tags, valid and index of every rank, two leave a cycle
  reg  [N_OUT*TAG_W-1:0] tag_reg;
  wire [N_OUT*TAG_W-1:0] tag_result;

  generate
    for (i = 0; i < N_OUT; i = i + 1) begin : g_tag
      wire [KEY_W-1:0] key = sort5_reg[KEY_W*i+:KEY_W];

      assign tag_result[TAG_W*i+:TAG_W] = {
        key[KEY_W-1:INDEX_W] != {WPT_W{1'b0}}, ~key[INDEX_W-1:0]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (result_load) begin
      tag_reg <= tag_result;
    end else begin
      tag_reg <= {{(FETCH_LANES * TAG_W) {1'b0}}, tag_reg[N_OUT*TAG_W-1:FETCH_LANES*TAG_W]};
    end
  end

  // Record fetch by index. A rank left empty has a zero key, so its index
  // reads as 63 and picks one of the zero rows past the candidates.
  wire [            WCAND_W-1:0] record_table [0:PLACES-1];
  wire [        FETCH_LANES-1:0] fetch_valid;
  wire [FETCH_LANES*WCAND_W-1:0] fetch_record;

  generate
    for (i = 0; i < PLACES; i = i + 1) begin : g_record
      if (i < N_CAND) begin : g_cand
        assign record_table[i] = s_wcand[WCAND_W*i+:WCAND_W];
      end else begin : g_empty
        assign record_table[i] = {WCAND_W{1'b0}};
      end
    end

    for (i = 0; i < FETCH_LANES; i = i + 1) begin : g_fetch
      wire [  TAG_W-1:0] tag = tag_reg[TAG_W*i+:TAG_W];
      wire [INDEX_W-1:0] index = tag[INDEX_W-1:0];

      assign fetch_valid[i] = tag[TAG_W-1];
      assign fetch_record[WCAND_W*i+:WCAND_W] = record_table[index];
    end
  endgenerate

  // Fetched ranks shift down through the staging registers, so rank 0 is at
  // the bottom when the output loads. The last pair goes straight to the
  // output, because the output must hold the previous region until then.
  reg [STAGED*WCAND_W-1:0] staged_record_reg;
  reg [        STAGED-1:0] staged_valid_reg;
  reg [ N_OUT*WCAND_W-1:0] rank_reg;
  reg [         N_OUT-1:0] rank_valid_reg;

  always @(posedge clk) begin
    staged_record_reg <= {fetch_record, staged_record_reg[STAGED*WCAND_W-1:FETCH_LANES*WCAND_W]};
    staged_valid_reg  <= {fetch_valid, staged_valid_reg[STAGED-1:FETCH_LANES]};
  end

  always @(posedge clk) begin
    if (fetch_load) begin
      rank_reg       <= {fetch_record, staged_record_reg};
      rank_valid_reg <= {fetch_valid, staged_valid_reg};
    end
  end

  assign out_start    = out_start_reg;
  assign out_tok      = out_tok_reg;
  assign m_rank       = rank_reg;
  assign m_rank_valid = rank_valid_reg;

endmodule
