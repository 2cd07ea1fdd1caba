`default_nettype none
// Bound checks of the truncating store
`include "brm_defs.vh"

module brm_trunc_store_chk #(
    parameter int CAP   = 24,
    parameter int CNT_W = 5,
    parameter int N_IN  = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [N_IN*`BRM_ROBJ_W-1:0] s_data,
    input logic [ CAP*`BRM_ROBJ_W-1:0] m_bank,
    input logic [           CNT_W-1:0] m_bank_cnt,
    input logic [     `BRM_DROP_W-1:0] m_drops,
    input logic                        m_overrun,
    input logic                        m_overrun_next,
    input logic [     `BRM_LATE_W-1:0] m_late_drops,
    input logic [            N_IN-1:0] new_ok,
    input logic                        s_complete,
    input logic                        s_close,
    input logic                        push,
    input logic [                 1:0] banks_after_pop,
    input logic [                 1:0] owed_reg,
    input logic [           CNT_W-1:0] count_reg,
    input logic [            N_IN-1:0] s_valid,
    input logic                        force_close,
    input logic                        drop_bundle,
    input logic                        truncated
);

  // Events are numbered by completions. A bundle that comes with s_complete
  // already belongs to the next event.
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

  // Port-level event ledger. A close names the oldest unclosed event, and a
  // bundle that arrives once its event is closed is late.
  localparam int W = `BRM_ROBJ_W;
  localparam int PT_W = `BRM_PT_W;
  localparam int KEY_W = `BRM_KEY_W;
  localparam int KEY_LSB = `BRM_PAYLOAD_W;

  typedef logic [PT_W+KEY_W-1:0] rank_t;

  rank_t       entered_q            [int] [$];
  int unsigned late_in_q            [int];
  int unsigned late_out_q           [int];
  int unsigned kept_dropped_q       [int];
  bit          reported_q           [int];
  int unsigned completes_q;
  int unsigned closes_q;
  int unsigned settle_q;
  int unsigned last_event_q;
  bit          last_late_q;
  bit          report_q;
  int unsigned report_event_q;
  bit          report_forced_q;
  bit          report_unstarted_q;

  bit          check_report;
  bit          keep_ranked_ok;
  bit          drop_lowest_ok;
  bit          kept_count_ok;
  bit          empty_force_close_ok;
  bit          check_settle;
  bit          conserved_ok;

  function automatic rank_t rank_of(input logic [W-1:0] object);
    return {object[PT_W-1:0], ~object[KEY_LSB+:KEY_W]};
  endfunction

  always @(posedge clk) begin
    int unsigned bundle_event;
    int unsigned count;
    int unsigned above;
    bit late;
    bit hit;
    bit report_check;
    bit keep_ok;
    bit drop_ok;
    bit count_ok;
    bit empty_ok;
    bit settle_check;
    bit sum_ok;
    rank_t objects[$];

    report_check = 1'b0;
    settle_check = 1'b0;
    if (!rst_n) begin
      entered_q.delete();
      late_in_q.delete();
      late_out_q.delete();
      kept_dropped_q.delete();
      reported_q.delete();
      completes_q = 0;
      closes_q = 0;
      settle_q = 0;
      last_late_q = 1'b0;
      report_q = 1'b0;
    end else begin
      // Report of the previous cycle's close
      if (report_q) begin
        objects = entered_q[report_event_q];
        count = objects.size();
        report_check = 1'b1;
        keep_ok = 1'b1;
        drop_ok = 1'b1;
        foreach (objects[n]) begin
          above = 0;
          foreach (objects[m]) if (objects[m] > objects[n]) above++;
          if (above < CAP) begin
            hit = above < m_bank_cnt && rank_of(m_bank[above*W+:W]) == objects[n];
            keep_ok &= hit;
          end else begin
            hit = m_bank_cnt == CNT_W'(CAP);
            for (int p = 0; p < CAP; p++) if (rank_of(m_bank[p*W+:W]) <= objects[n]) hit = 1'b0;
            drop_ok &= hit;
          end
        end
        count_ok = m_bank_cnt == CNT_W'(count < CAP ? count : CAP) && m_overrun == report_forced_q;
        empty_ok = !report_unstarted_q || (m_bank_cnt == '0 && m_drops == '0 && m_overrun);
        kept_dropped_q[report_event_q] = m_bank_cnt + m_drops;
        reported_q[report_event_q] = 1'b1;
      end

      // Late drops show a cycle after their bundle
      if (last_late_q) late_out_q[last_event_q] += m_late_drops;

      // Settled once reported, completed and late drops counted
      if (reported_q.exists(settle_q) && completes_q > settle_q) begin
        settle_check = 1'b1;
        sum_ok = kept_dropped_q[settle_q] + late_out_q[settle_q] ==
            entered_q[settle_q].size() + late_in_q[settle_q];
        entered_q.delete(settle_q);
        late_in_q.delete(settle_q);
        late_out_q.delete(settle_q);
        kept_dropped_q.delete(settle_q);
        reported_q.delete(settle_q);
        settle_q++;
      end

      // This cycle's bundle
      bundle_event = completes_q + (s_complete ? 1 : 0);
      late = closes_q + (s_close ? 1 : 0) > bundle_event;
      last_late_q = 1'b0;
      last_event_q = bundle_event;
      if (!entered_q.exists(bundle_event)) entered_q[bundle_event] = {};
      if (!late_in_q.exists(bundle_event)) late_in_q[bundle_event] = 0;
      if (!late_out_q.exists(bundle_event)) late_out_q[bundle_event] = 0;
      for (int j = 0; j < N_IN; j++)
      if (s_valid[j]) begin
        if (late) begin
          late_in_q[bundle_event]++;
          last_late_q = 1'b1;
        end else begin
          entered_q[bundle_event].push_back(rank_of(s_data[j*W+:W]));
        end
      end

      // This cycle's close
      report_q = s_close;
      if (s_close) begin
        report_event_q = closes_q;
        report_forced_q = !(bundle_event > closes_q);
        report_unstarted_q = closes_q > bundle_event;
        if (!entered_q.exists(closes_q)) entered_q[closes_q] = {};
        if (!late_in_q.exists(closes_q)) late_in_q[closes_q] = 0;
        if (!late_out_q.exists(closes_q)) late_out_q[closes_q] = 0;
        closes_q++;
      end
      if (s_complete) completes_q++;
    end

    // The checks are registered so that every assertion samples a settled pair
    check_report <= report_check;
    keep_ranked_ok <= keep_ok;
    drop_lowest_ok <= drop_ok;
    kept_count_ok <= count_ok;
    empty_force_close_ok <= empty_ok;
    check_settle <= settle_check;
    conserved_ok <= sum_ok;
  end

  keep_ranked :
  assert property (@(posedge clk) disable iff (!rst_n) check_report |-> keep_ranked_ok)
  else $error("store keeps an object out of rank order or drops one inside the cap");

  drop_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) check_report |-> drop_lowest_ok)
  else $error("store drops an object that ranks above a kept one");

  kept_count :
  assert property (@(posedge clk) disable iff (!rst_n) check_report |-> kept_count_ok)
  else $error("store count %0d or overrun flag wrong", m_bank_cnt);

  empty_force_close :
  assert property (@(posedge clk) disable iff (!rst_n) check_report |-> empty_force_close_ok);

  conserved :
  assert property (@(posedge clk) disable iff (!rst_n) check_settle |-> conserved_ok)
  else $error("kept, dropped and late objects do not add up to the arrivals");

  no_write_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) (new_ok != '0) |-> (bundle_event >= closed_now))
  else $error("store write for event %0d after its close", bundle_event);

  bank_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (banks_after_pop < 2'd2))
  else $error("closed bank FIFO overflow");

  owed_no_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) owed_reg != 2'd3);

  // An object that is not merged is counted as a late drop in the next cycle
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

  overrun_next :
  assert property (@(posedge clk) disable iff (!rst_n) m_overrun == $past(m_overrun_next))
  else $error("overrun flag %b is not the next value of the cycle before", m_overrun);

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
    .s_data         (s_data),
    .m_bank         (m_bank),
    .m_bank_cnt     (m_bank_cnt),
    .m_drops        (m_drops),
    .m_overrun      (bank0_overrun_reg),
    .m_overrun_next (m_overrun_next),
    .m_late_drops   (m_late_drops),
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
    .truncated      (push_drops != '0)
);
`default_nettype wire
