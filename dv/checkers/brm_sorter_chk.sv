`default_nettype none
`include "brm_defs.vh"

// Bound checks of the region sorter
module brm_sorter_chk (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    in_start,
    input logic [                             5:0] in_tok,
    input logic [    `BRM_N_CAND*`BRM_WCAND_W-1:0] s_wcand,
    input logic                                    out_start,
    input logic [                             5:0] out_tok,
    input logic [`BRM_N_OUT_CAND*`BRM_WCAND_W-1:0] m_rank,
    input logic [             `BRM_N_OUT_CAND-1:0] m_rank_valid,
    input logic                                    result_load,
    input logic                                    fetch_load,
    input logic [                             1:0] fetch_valid,
    input logic [                            13:0] fetch_tag
);

  localparam int N_CAND = `BRM_N_CAND;
  localparam int N_OUT = `BRM_N_OUT_CAND;
  localparam int WCAND_W = `BRM_WCAND_W;
  localparam int LATENCY = `BRM_L_SORT;
  localparam int PERIOD = `BRM_SLOT_PERIOD;
  localparam int INDEX_W = 6;
  localparam int TAG_W = INDEX_W + 1;
  localparam int FETCH_CYCLES = N_OUT / 2;

  function automatic int eligible_count(logic [N_CAND*WCAND_W-1:0] wcand);
    int count = 0;
    for (int i = 0; i < N_CAND; i++) begin
      logic [WCAND_W-1:0] rec = wcand[WCAND_W*i+:WCAND_W];
      if (rec[`BRM_CAND_VALID] && rec[`BRM_CAND_CORE] && (rec[`BRM_WCAND_WPT] != '0)) count++;
    end
    return count;
  endfunction

  function automatic int valid_count(logic [N_OUT-1:0] valid);
    int count = 0;
    for (int i = 0; i < N_OUT; i++) count += int'(valid[i]);
    return count;
  endfunction

  function automatic logic ranks_ordered(logic [N_OUT*WCAND_W-1:0] rank, logic [N_OUT-1:0] valid);
    for (int r = 0; r + 1 < N_OUT; r++) begin
      logic [WCAND_W-1:0] upper = rank[WCAND_W*r+:WCAND_W];
      logic [WCAND_W-1:0] lower = rank[WCAND_W*(r+1)+:WCAND_W];
      if (valid[r+1] && !valid[r]) return 1'b0;
      if (valid[r+1] && (lower[`BRM_WCAND_WPT] > upper[`BRM_WCAND_WPT])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic ranks_eligible(logic [N_OUT*WCAND_W-1:0] rank, logic [N_OUT-1:0] valid);
    for (int r = 0; r < N_OUT; r++) begin
      logic [WCAND_W-1:0] rec = rank[WCAND_W*r+:WCAND_W];
      if (valid[r] && !(rec[`BRM_CAND_VALID] && rec[`BRM_CAND_CORE] && (rec[`BRM_WCAND_WPT] != '0)))
        return 1'b0;
      if (!valid[r] && (rec != '0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic ranks_from_input(logic [N_OUT*WCAND_W-1:0] rank, logic [N_OUT-1:0] valid,
                                            logic [N_CAND*WCAND_W-1:0] wcand);
    for (int r = 0; r < N_OUT; r++) begin
      logic found = !valid[r];
      for (int i = 0; i < N_CAND; i++)
      if (rank[WCAND_W*r+:WCAND_W] == wcand[WCAND_W*i+:WCAND_W]) found = 1'b1;
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic ranks_tied(logic [N_OUT*WCAND_W-1:0] rank, logic [N_OUT-1:0] valid);
    for (int r = 0; r + 1 < N_OUT; r++) begin
      logic [WCAND_W-1:0] upper = rank[WCAND_W*r+:WCAND_W];
      logic [WCAND_W-1:0] lower = rank[WCAND_W*(r+1)+:WCAND_W];
      if (valid[r+1] && lower[`BRM_WCAND_WPT] == upper[`BRM_WCAND_WPT]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Cycles since the last start, saturating
  int unsigned since_start;
  logic        started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= 0;
      started     <= 1'b0;
    end else if (in_start) begin
      since_start <= 1;
      started     <= 1'b1;
    end else if (since_start < 1000) begin
      since_start <= since_start + 1;
    end
  end

  // Start and token history, index k is k cycles ago
  logic [LATENCY:1] start_history;
  logic [      5:0] tok_history   [1:LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_history <= '0;
    end else begin
      start_history <= {start_history[LATENCY-1:1], in_start};
    end
    tok_history[1] <= in_tok;
    for (int k = 2; k <= LATENCY; k++) tok_history[k] <= tok_history[k-1];
  end

  int                        expected_count;
  logic [N_CAND*WCAND_W-1:0] start_wcand;
  always_ff @(posedge clk) begin
    if (in_start) begin
      expected_count <= eligible_count(s_wcand);
      start_wcand    <= s_wcand;
    end
  end

  // Fetch cycles since the ranks left the network
  int unsigned since_result;
  always_ff @(posedge clk) begin
    if (!rst_n) since_result <= 1000;
    else if (result_load) since_result <= 0;
    else if (since_result < 1000) since_result <= since_result + 1;
  end

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_start && started |-> since_start >= PERIOD)
  else $error("sorter start %0d cycles after the previous one", since_start);

  a_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !in_start && since_start < PERIOD |-> $stable(
      s_wcand
  ) && $stable(
      in_tok
  ))
  else $error("sorter input changed inside its window");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> ##LATENCY out_start)
  else $error("sorter output not at start + %0d", LATENCY);

  a_no_spurious_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> start_history[LATENCY])
  else $error("sorter output without a start");

  a_token :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> out_tok == tok_history[LATENCY])
  else $error("sorter token %h, started with %h", out_tok, tok_history[LATENCY]);

  a_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> ranks_ordered(
      m_rank, m_rank_valid
  ))
  else $error("sorter output not in descending weighted pT");

  a_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> ranks_eligible(
      m_rank, m_rank_valid
  ))
  else $error("sorter sent an ineligible candidate or a non-zero empty rank");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> valid_count(
      m_rank_valid
  ) == ((expected_count > N_OUT) ? N_OUT : expected_count))
  else
    $error("sorter sent %0d candidates of %0d eligible", valid_count(m_rank_valid), expected_count);

  a_records :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> ranks_from_input(
      m_rank, m_rank_valid, start_wcand
  ))
  else $error("sorter sent a record that is not one of the region's candidates");

  // Valid ranks come first, so a fetch pair never has a gap and never points
  // past the last candidate.
  a_fetch_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_result < FETCH_CYCLES |-> (!fetch_valid[0] || (int'(fetch_tag[INDEX_W-1:0]) < N_CAND)) &&
      (!fetch_valid[1] || (int'(fetch_tag[TAG_W+:INDEX_W]) < N_CAND)) &&
      (fetch_valid[0] || !fetch_valid[1]))
  else $error("sorter fetch pair %h out of range or out of order", fetch_tag);

  a_fetch_window :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_load |-> since_result == FETCH_CYCLES - 1)
  else $error("sorter output loaded %0d cycles after the network result", since_result + 1);

  // Cover points
  c_sort_empty :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && expected_count == 0);

  c_sort_exactly_16 :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && expected_count == N_OUT);

  c_sort_over_16 :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && expected_count > N_OUT);

  c_sort_tie :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && ranks_tied(
      m_rank, m_rank_valid
  ));

endmodule

bind brm_sorter brm_sorter_chk u_sorter_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_start    (in_start),
    .in_tok      (in_tok),
    .s_wcand     (s_wcand),
    .out_start   (out_start),
    .out_tok     (out_tok),
    .m_rank      (m_rank),
    .m_rank_valid(m_rank_valid),
    .result_load (result_load),
    .fetch_load  (fetch_load),
    .fetch_valid (fetch_valid),
    .fetch_tag   (tag_reg[13:0])
);
`default_nettype wire
