`default_nettype none
`include "brm_defs.vh"

// Bound checker for brm_tm_collect_lane
module brm_tm_collect_lane_chk (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   s_sched_valid,
    input wire [                  `BRM_ID_W-1:0] s_sched_id,
    input wire [              `BRM_OFFSET_W-1:0] s_sched_offset,
    input wire [ `BRM_N_STREAMS*`BRM_DATA_W-1:0] s_cand_tdata,
    input wire [             `BRM_N_STREAMS-1:0] s_cand_tvalid,
    input wire [`BRM_N_STREAMS*`BRM_TUSER_W-1:0] s_cand_tuser,
    input wire [ `BRM_N_STREAMS*`BRM_DATA_W-1:0] m_cand_tdata,
    input wire [             `BRM_N_STREAMS-1:0] m_cand_tvalid,
    input wire [             `BRM_N_STREAMS-1:0] m_cand_tlast,
    input wire [`BRM_N_STREAMS*`BRM_TUSER_W-1:0] m_cand_tuser,
    input wire [                            3:0] fifo_count,
    input wire                                   due,
    input wire                                   skip_due,
    input wire                                   busy,
    input wire                                   m_subst,
    input wire                                   m_order_error
);

  localparam int N_STREAMS = `BRM_N_STREAMS;
  localparam int USER_W = `BRM_TUSER_W;
  localparam int DATA_W = `BRM_DATA_W;
  localparam int FLAGS_W = `BRM_FLAGS_W;
  localparam int DEPTH = 8;
  localparam logic [FLAGS_W-1:0] SUBST_FLAGS = FLAGS_W'((1 << `BRM_FLAG_ERROR) | (1 << `BRM_FLAG_SUBST));

  // Beat 0 leaves 250 cycles after the grid point (start cycle less offset).
  // That is cycle 253 of the chip, less the three distributor stages.
  localparam int FIRST_BEAT = `BRM_LATENCY - `BRM_D_IN - `BRM_OUT_BEATS + 1;
  localparam int LAST_BEAT = FIRST_BEAT + `BRM_OUT_BEATS - 1;
  localparam int SLOTS = 6;

  default clocking cb @(posedge clk);
  endclocking

  wire [N_STREAMS-1:0] valid = m_cand_tvalid;
  wire [N_STREAMS-1:0] last = m_cand_tlast;
  wire [USER_W-1:0] user0 = m_cand_tuser[USER_W-1:0];
  int beat;
  bit open;
  always @(posedge clk) begin
    if (!rst_n) begin
      beat <= 0;
      open <= 1'b0;
    end else begin
      if (valid[0]) beat <= last[0] ? 0 : beat + 1;
      open <= valid[0] & ~last[0];
    end
  end

  // Events of the lane in grid order with their age and id. A push moves
  // each queued event of rank r (1 for the newest) that lies under 60 * r
  // cycles before it to exactly 60 * r cycles before it. Queued events are
  // then at least 60 cycles apart, and the oldest of them at least 53
  // behind an event already due, so six entries cover the 298 cycles from a
  // grid point to the last beat.
  localparam int PERIOD = `BRM_EVENT_PERIOD;
  localparam int DUE_AGE = FIRST_BEAT - 2;
  localparam int MOVE_MAX = 7;
  wire push = s_sched_valid;
  wire [2:0] push_offset = s_sched_offset;
  logic [2:0] events;
  logic [SLOTS-1:0][8:0] age;
  logic [SLOTS-1:0][31:0] event_id;
  logic [SLOTS-1:0] event_moved;

  // Cycles since the last beat 0 sent, PERIOD when none is that close. An
  // event whose beat 0 would fall closer than that is skipped.
  logic [6:0] since;
  wire head_due = (events != '0) && (age[0] == 9'(FIRST_BEAT));
  wire skip = head_due && (since < 7'(PERIOD));
  wire head_beat = (events != '0) && (age[0] >= 9'(FIRST_BEAT)) && !skip;
  wire head_last = (events != '0) && (age[0] == 9'(LAST_BEAT));
  wire pop = head_last || skip;
  wire first_beat = head_beat && (age[0] == 9'(FIRST_BEAT));
  wire head_moved = (events != '0) && event_moved[0];

  // Ages that the push gives the queued entries
  logic [SLOTS-1:0] move;
  logic [SLOTS-1:0][8:0] moved_age;
  logic move_ok;
  int queued;
  always_comb begin
    queued  = 0;
    move_ok = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      moved_age[i] = 9'(push_offset) + 9'(PERIOD * (int'(events) - i));
      queued += int'(i < int'(events) && age[i] < 9'(DUE_AGE));
      move[i] = push && (i < int'(events)) && (age[i] < 9'(DUE_AGE)) && (age[i] < moved_age[i]);
      if (move[i] && i > 0) move_ok &= age[i-1] >= moved_age[i] + 9'(PERIOD - MOVE_MAX);
      if (move[i] && i == 0 && since < 7'(PERIOD))
        move_ok &= moved_age[i] + 9'(PERIOD - MOVE_MAX) <= 9'(FIRST_BEAT) + 9'(since);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
      since  <= 7'(PERIOD);
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (pop) begin
          age[i] <= (i + 1 < SLOTS) ? (move[i+1] ? moved_age[i+1] : age[i+1]) + 1'b1 : '0;
          event_id[i] <= (i + 1 < SLOTS) ? event_id[i+1] : '0;
          event_moved[i] <= (i + 1 < SLOTS) ? event_moved[i+1] || move[i+1] : 1'b0;
        end else begin
          age[i] <= (move[i] ? moved_age[i] : age[i]) + 1'b1;
          event_moved[i] <= event_moved[i] || move[i];
        end
        if (push && 3'(i) == events - 3'(pop)) begin
          age[i] <= 9'(push_offset) + 1'b1;
          event_id[i] <= s_sched_id;
          event_moved[i] <= 1'b0;
        end
      end
      events <= events + 3'(push) - 3'(pop);
      since  <= first_beat ? 7'd1 : (since < 7'(PERIOD)) ? since + 1'b1 : since;
    end
  end

  // The schedule as the distributor sends it. A grid point lies at least 60
  // cycles after the one before it, or 53 to 59 cycles after it with offset
  // 0 for an early lock. Each event moves at most once, so a moved event
  // stays at least 53 cycles behind the one before it.
  logic [6:0] gap;
  logic gap_known;
  always @(posedge clk) begin
    if (!rst_n) begin
      gap_known <= 1'b0;
      gap <= '0;
    end else if (push) begin
      gap_known <= 1'b1;
      gap <= 7'(push_offset) + 1'b1;
    end else if (gap < 7'(PERIOD + MOVE_MAX)) begin
      gap <= gap + 1'b1;
    end
  end

  a_sched_spacing :
  assert property (disable iff (!rst_n)
      push && gap_known |-> gap >= 7'(PERIOD) + 7'(push_offset) ||
          (push_offset == '0 && gap >= 7'(PERIOD - MOVE_MAX)));

  a_sched_move :
  assert property (disable iff (!rst_n) push |-> move_ok);

  a_queue_room :
  assert property (disable iff (!rst_n) push |-> events - 3'(pop) < 3'(SLOTS));

  c_collector_moved :
  cover property (disable iff (!rst_n) move != '0);

  c_collector_moved_some :
  cover property (disable iff (!rst_n) move != '0 && $countones(move) < queued);

  c_collector_skipped :
  cover property (disable iff (!rst_n) skip);

  // Exactly 48 beats per event at the fixed latency, TLAST on beat 47
  a_event_beats :
  assert property (disable iff (!rst_n) valid == {N_STREAMS{head_beat}});

  a_event_last :
  assert property (disable iff (!rst_n) last == {N_STREAMS{head_last}});

  // Beat 0s of the lane are at least 60 cycles apart, counted on the output
  // alone
  logic [6:0] out_since;
  always @(posedge clk) begin
    if (!rst_n) out_since <= 7'(PERIOD);
    else if (valid[0] && beat == 0) out_since <= 7'd1;
    else if (out_since < 7'(PERIOD)) out_since <= out_since + 1'b1;
  end

  a_beat0_spacing :
  assert property (disable iff (!rst_n) valid[0] && beat == 0 |-> out_since >= 7'(PERIOD));

  // Streams of a lane are beat-aligned
  a_aligned :
  assert property (disable iff (!rst_n) valid == '0 || valid == '1);

  a_last_aligned :
  assert property (disable iff (!rst_n) last == '0 || last == '1);

  a_last_valid :
  assert property (disable iff (!rst_n) (last & ~valid) == '0);

  // Every event is 48 consecutive beats with TLAST on the last
  a_last_beat :
  assert property (disable iff (!rst_n) valid[0] |-> (last[0] == (beat == `BRM_OUT_BEATS - 1)));

  a_no_gap :
  assert property (disable iff (!rst_n) open |-> valid[0]);

  // Schedule queue and event overlap
  a_fifo_depth :
  assert property (disable iff (!rst_n) fifo_count <= DEPTH);

  a_fifo_push :
  assert property (disable iff (!rst_n) fifo_count == DEPTH |=> fifo_count <= DEPTH);

  a_due_idle :
  assert property (disable iff (!rst_n) due |-> !busy);

  // Event starts of the lane at least 60 cycles apart
  logic [6:0] start_since;
  always @(posedge clk) begin
    if (!rst_n) start_since <= 7'(PERIOD);
    else if (due && !skip_due) start_since <= 7'd1;
    else if (start_since < 7'(PERIOD)) start_since <= start_since + 1'b1;
  end

  a_start_spacing :
  assert property (disable iff (!rst_n) due && !skip_due |-> start_since >= 7'(PERIOD));

  a_skip_due :
  assert property (disable iff (!rst_n) skip_due |-> due);

  c_collector_substituted :
  cover property (disable iff (!rst_n) valid[0] && beat == 0 && user0[32+`BRM_FLAG_SUBST]);

  c_collector_cut_in_output :
  cover property (disable iff (!rst_n)
      valid[0] && !user0[32+`BRM_FLAG_SUBST] ##1 valid[0] && user0[32+`BRM_FLAG_SUBST]);

  c_collector_queue_deep :
  cover property (disable iff (!rst_n) fifo_count >= 4'd5);

  // The reset is the case, so no disable
  c_collector_reset_in_output :
  cover property (!rst_n && open);

  // Instance beats of two and three cycles ago, behind the output beat of
  // this cycle and of the cycle before
  logic [N_STREAMS-1:0] in_valid_q1, in_valid_q2, in_valid_q3;
  logic [N_STREAMS-1:0][USER_W-1:0] in_user_q1, in_user_q2;
  logic [N_STREAMS-1:0][DATA_W-1:0] in_data_q1, in_data_q2;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q1 <= '0;
      in_valid_q2 <= '0;
      in_valid_q3 <= '0;
    end else begin
      in_valid_q1 <= s_cand_tvalid;
      in_valid_q2 <= in_valid_q1;
      in_valid_q3 <= in_valid_q2;
    end
    for (int i = 0; i < N_STREAMS; i++) begin
      in_user_q1[i] <= s_cand_tuser[i*USER_W+:USER_W];
      in_data_q1[i] <= s_cand_tdata[i*DATA_W+:DATA_W];
    end
    in_user_q2 <= in_user_q1;
    in_data_q2 <= in_data_q1;
  end

  // Cycles of rst_n low, one to three cycles ago. The lane counts as valid
  // in its first cycle out of reset, because the instances leave reset a
  // cycle later.
  logic [2:0] reset_q;

  always @(posedge clk) reset_q <= {reset_q[1:0], !rst_n};

  // Reference of the per-beat rule. Beat 0 is forwarded on all streams
  // only if all six show the scheduled id, and from then on a stream is
  // forwarded until its first beat that is missing or has another id.
  logic [N_STREAMS-1:0] beat_ok;
  logic [N_STREAMS-1:0] null_beat;
  logic [N_STREAMS-1:0] failed;
  logic [N_STREAMS-1:0][FLAGS_W-1:0] last_flags;
  logic order_seen;
  wire id_change = head_beat && !first_beat && |(~failed & in_valid_q2 & ~beat_ok);

  // The instance sends a moved or skipped event at its old time, up to 7
  // cycles after the moved due. Neither its beat 0 nor a rise in those 7
  // cycles is an order error.
  wire moved_due = skip || (first_beat && head_moved);
  logic [2:0] moved_quiet;
  always @(posedge clk) begin
    if (!rst_n) moved_quiet <= '0;
    else if (moved_due) moved_quiet <= 3'(MOVE_MAX);
    else if (moved_quiet != '0) moved_quiet <= moved_quiet - 1'b1;
  end

  wire any_rise = (|in_valid_q2) && !(|in_valid_q3) && !reset_q[1] && !reset_q[2];
  wire rise = any_rise && moved_quiet == '0;
  wire exp_subst = skip || (head_beat && (|null_beat) && (first_beat || failed == '0));
  wire exp_order = moved_due ? 1'b0 : first_beat ? ((|in_valid_q2) && !(&beat_ok)) :
      (rise || (id_change && !order_seen));

  always_comb begin
    for (int i = 0; i < N_STREAMS; i++)
    beat_ok[i] = in_valid_q2[i] && (in_user_q2[i][`BRM_TUSER_ID] == event_id[0]);
    for (int i = 0; i < N_STREAMS; i++)
    null_beat[i] = head_beat && (first_beat ? !(&beat_ok) : (failed[i] || !beat_ok[i]));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      failed <= '0;
      order_seen <= 1'b0;
    end else begin
      failed <= (head_beat && !head_last) ? null_beat : '0;
      order_seen <= !first_beat && (order_seen || id_change);
    end
    for (int i = 0; i < N_STREAMS; i++) begin
      if (head_beat && !null_beat[i]) last_flags[i] <= in_user_q2[i][`BRM_TUSER_FLAGS];
      else if (first_beat) last_flags[i] <= '0;
    end
  end

  // The lane counts a substituted event at its first null beat or at the
  // due of a skipped event. It counts an order error at a wrong beat 0 of an
  // event that has not moved, at the first id change of an event, and where
  // the instance starts a burst outside beat 0 and outside the quiet cycles.
  // Both are seen one cycle ahead of the output beat.
  logic subst_q;
  logic order_q;

  always @(posedge clk) begin
    subst_q <= rst_n && m_subst;
    order_q <= rst_n && m_order_error;
  end

  a_subst_counted :
  assert property (disable iff (!rst_n) subst_q == exp_subst);

  a_order_counted :
  assert property (disable iff (!rst_n) order_q == exp_order);

  c_collector_id_change :
  cover property (disable iff (!rst_n) id_change && !order_seen);

  // Moved events sent at their moved due, and the rise of their instance
  // beats inside and just past the quiet cycles
  c_collector_moved_sent :
  cover property (disable iff (!rst_n) first_beat && head_moved);

  c_collector_moved_rise_quiet :
  cover property (disable iff (!rst_n) any_rise && moved_quiet != '0);

  c_collector_moved_rise_counted :
  cover property (disable iff (!rst_n) rise && $past(moved_quiet) == 3'd1);

  genvar p;

  // A substituted beat is a flagged null with the same id on all streams
  for (p = 0; p < N_STREAMS; p = p + 1) begin : g_stream
    wire [ USER_W-1:0] user = m_cand_tuser[p*USER_W+:USER_W];
    wire [ DATA_W-1:0] data = m_cand_tdata[p*DATA_W+:DATA_W];
    wire [FLAGS_W-1:0] kept_flags = first_beat ? '0 : last_flags[p];

    a_subst_error :
    assert property (disable iff (!rst_n) valid[p] && user[32+`BRM_FLAG_SUBST] |-> user[32+`BRM_FLAG_ERROR]);

    a_event_id :
    assert property (disable iff (!rst_n) head_beat |-> user[`BRM_TUSER_ID] == event_id[0]);

    a_same_id :
    assert property (disable iff (!rst_n) valid[p] |-> user[`BRM_TUSER_ID] == user0[`BRM_TUSER_ID]);

    // Every beat is the instance's own or a null word that keeps the flags
    // of the stream's last forwarded beat
    a_forwarded :
    assert property (disable iff (!rst_n)
        head_beat && !null_beat[p] |-> data == in_data_q2[p] && user == in_user_q2[p]);

    a_null :
    assert property (disable iff (!rst_n)
        null_beat[p] |-> data == '0 && user == {kept_flags | SUBST_FLAGS, event_id[0]});
  end

endmodule

bind brm_tm_collect_lane brm_tm_collect_lane_chk u_collect_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_sched_valid(s_sched_valid),
    .s_sched_id(s_sched_id),
    .s_sched_offset(s_sched_offset),
    .s_cand_tdata(s_cand_tdata),
    .s_cand_tvalid(s_cand_tvalid),
    .s_cand_tuser(s_cand_tuser),
    .m_cand_tdata(m_cand_tdata),
    .m_cand_tvalid(m_cand_tvalid),
    .m_cand_tlast(m_cand_tlast),
    .m_cand_tuser(m_cand_tuser),
    .fifo_count(count_reg),
    .due(due_reg),
    .skip_due(skip_reg),
    .busy(busy_reg),
    .m_subst(m_subst),
    .m_order_error(m_order_error)
);
`default_nettype wire
