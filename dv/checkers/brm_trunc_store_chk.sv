// Truncating store: no write after the close, bank FIFO bounds
`include "brm_defs.vh"

module brm_trunc_store_chk #(
    parameter int CAP   = 24,
    parameter int CNT_W = 5,
    parameter int N_IN  = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [       N_IN-1:0] new_ok,
    input logic                   s_complete,
    input logic                   s_close,
    input logic                   push,
    input logic [            1:0] banks_after_pop,
    input logic [            1:0] owed_reg,
    input logic [      CNT_W-1:0] count_reg,
    input logic [       N_IN-1:0] s_valid,
    input logic                   force_close,
    input logic                   drop_bundle,
    input logic                   truncated,
    input logic [`BRM_LATE_W-1:0] m_late_drops
);

  // events are numbered by completions, a bundle with s_complete already
  // belongs to the next event
  logic [15:0] filled_q;
  logic [15:0] closed_q;
  wire  [15:0] bundle_event = filled_q + 16'(s_complete);
  wire  [15:0] closed_now = closed_q + 16'(s_close);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_q <= '0;
      closed_q <= '0;
    end else begin
      filled_q <= filled_q + 16'(s_complete);
      closed_q <= closed_q + 16'(s_close);
    end
  end

  no_write_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) (new_ok != '0) |-> (bundle_event >= closed_now))
  else $error("store write for event %0d after its close", bundle_event);

  bank_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (banks_after_pop < 2'd2))
  else $error("closed bank FIFO overflow");

  owed_no_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) owed_reg != 2'd3);

  // an object that is not merged is counted as a late drop in the next cycle
  logic [`BRM_LATE_W-1:0] unmerged_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) unmerged_reg <= '0;
    else unmerged_reg <= `BRM_LATE_W'($countones(s_valid & ~new_ok));
  end

  late_counted :
  assert property (@(posedge clk) disable iff (!rst_n) m_late_drops == unmerged_reg)
  else $error("store counted %0d late drops for %0d unmerged objects", m_late_drops, unmerged_reg);

  list_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= CAP);

  // Cover points
  c_store_at_cap :
  cover property (@(posedge clk) disable iff (!rst_n) count_reg == CNT_W'(CAP) && new_ok != '0);

  c_store_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) push && truncated);

  c_store_two_banks :
  cover property (@(posedge clk) disable iff (!rst_n) push && banks_after_pop == 2'd1);

  c_store_force_close :
  cover property (@(posedge clk) disable iff (!rst_n) force_close);

  c_store_late_object :
  cover property (@(posedge clk) disable iff (!rst_n) drop_bundle && s_valid != '0);

endmodule

bind brm_trunc_store brm_trunc_store_chk #(
    .CAP  (CAP),
    .CNT_W(CNT_W),
    .N_IN (N_IN)
) u_trunc_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .new_ok         (new_ok),
    .s_complete     (s_complete),
    .s_close        (s_close),
    .push           (push),
    .banks_after_pop(banks_after_pop),
    .owed_reg       (owed_reg),
    .count_reg      (count_reg),
    .s_valid        (s_valid),
    .force_close    (force_close),
    .drop_bundle    (drop_bundle),
    .truncated      (push_drops != '0),
    .m_late_drops   (m_late_drops)
);
