`default_nettype none
// Collector proof harness for one output lane
`include "brm_defs.vh"

module brm_tm_collector_formal #(
    parameter int Lane = 0
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic [                           `BRM_N_SLOTS-1:0] sched_valid,
    input logic [                 `BRM_N_SLOTS*`BRM_ID_W-1:0] sched_id,
    input logic [             `BRM_N_SLOTS*`BRM_OFFSET_W-1:0] sched_offset,
    input logic [ `BRM_N_INST*`BRM_N_STREAMS*`BRM_DATA_W-1:0] cand_tdata,
    input logic [             `BRM_N_INST*`BRM_N_STREAMS-1:0] cand_tvalid,
    input logic [             `BRM_N_INST*`BRM_N_STREAMS-1:0] cand_tlast,
    input logic [`BRM_N_INST*`BRM_N_STREAMS*`BRM_TUSER_W-1:0] cand_tuser
);

  localparam int Streams = `BRM_N_STREAMS;
  localparam int UserW = `BRM_TUSER_W;
  localparam int Period = `BRM_EVENT_PERIOD;
  localparam int HeaderWindow = `BRM_HDR_WINDOW;

  // Beat 0 leaves 250 cycles after the grid point (start cycle less offset).
  // That is cycle 253 of the chip, less the three distributor stages.
  localparam int FirstBeat = `BRM_LATENCY - `BRM_D_IN - `BRM_OUT_BEATS + 1;
  localparam int LastBeat = FirstBeat + `BRM_OUT_BEATS - 1;
  localparam int TimeW = 9;

  logic [ `BRM_N_INST*`BRM_N_STREAMS*`BRM_DATA_W-1:0] out_tdata;
  logic [             `BRM_N_INST*`BRM_N_STREAMS-1:0] out_tvalid;
  logic [             `BRM_N_INST*`BRM_N_STREAMS-1:0] out_tlast;
  logic [`BRM_N_INST*`BRM_N_STREAMS*`BRM_TUSER_W-1:0] out_tuser;
  logic                                               subst;
  logic                                               order_error;

  brm_tm_collector dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_sched_valid     (sched_valid),
      .s_sched_id        (sched_id),
      .s_sched_offset    (sched_offset),
      .s_cand_tdata      (cand_tdata),
      .s_cand_tvalid     (cand_tvalid),
      .s_cand_tlast      (cand_tlast),
      .s_cand_tuser      (cand_tuser),
      .m_axis_cand_tdata (out_tdata),
      .m_axis_cand_tvalid(out_tvalid),
      .m_axis_cand_tlast (out_tlast),
      .m_axis_cand_tuser (out_tuser),
      .ev_subst          (subst),
      .ev_order_error    (order_error)
  );

  logic started = 1'b0;

  // Events of the lane in grid order, each with its age since the grid point,
  // its id and whether a push has moved it. A push moves each queued event of
  // rank r (1 for the newest) that lies under 60 * r cycles before it to
  // exactly 60 * r cycles before it. Queued events are then at least 60
  // cycles apart and the oldest of them at least 53 behind an event already
  // due, so six entries cover the 298 cycles from a grid point to the last
  // beat.
  localparam int Slots = 6;
  localparam int DueAge = FirstBeat - 2;
  localparam int MoveMax = 7;
  localparam int GapMax = Period + MoveMax;
  localparam int BeatMax = 59;

  logic                        push;
  logic [      2:0]            offset;
  logic [      2:0]            count_reg;
  logic [Slots-1:0][TimeW-1:0] age_reg;
  logic [Slots-1:0][     31:0] id_reg;
  logic [Slots-1:0]            moved_reg;
  logic                        pop;

  assign push   = sched_valid[Lane];
  assign offset = sched_offset[Lane*3+:3];

  // Cycles since the last beat 0 sent, Period when none is that close. The
  // head is skipped at its due when its beat 0 would come under Period
  // cycles after that one.
  logic [6:0] since_reg;
  logic       skip;

  assign skip = (count_reg != '0) && (age_reg[0] == TimeW'(DueAge + 1)) &&
      (since_reg < 7'(Period - 1));
  assign pop = (count_reg != '0) && ((age_reg[0] == TimeW'(LastBeat)) || skip);

  // Ages that the push gives the queued entries
  logic [Slots-1:0]            move;
  logic [Slots-1:0][TimeW-1:0] moved_age;
  logic [Slots-1:0][TimeW-1:0] next_age;
  logic                        move_ok;

  always_comb begin
    move_ok = 1'b1;
    for (int i = 0; i < Slots; i++) begin
      moved_age[i] = TimeW'(offset) + TimeW'(Period) * (TimeW'(count_reg) - TimeW'(i));
      move[i] = push && (3'(i) < count_reg) && (age_reg[i] < TimeW'(DueAge)) &&
          (age_reg[i] < moved_age[i]);
      next_age[i] = (move[i] ? moved_age[i] : age_reg[i]) + 1'b1;
      if (move[i] && i > 0)
        move_ok = move_ok && (age_reg[i-1] >= moved_age[i] + TimeW'(Period - MoveMax));
      if (move[i] && i == 0 && since_reg < 7'(Period))
        move_ok = move_ok &&
            (moved_age[i] + TimeW'(Period - MoveMax) <= TimeW'(FirstBeat) + TimeW'(since_reg));
    end
  end

  // Cycles since the latest grid point, for the slot spacing
  logic [6:0] gap_reg;
  logic [6:0] gap;

  assign gap = push ? 7'(offset) : gap_reg;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      count_reg <= '0;
      gap_reg   <= 7'(Period - HeaderWindow);
    end else begin
      gap_reg <= (gap < 7'(GapMax)) ? gap + 1'b1 : gap;
      for (int i = 0; i < Slots; i++) begin
        if (pop) begin
          age_reg[i] <= (i + 1 < Slots) ? next_age[i+1] : '0;
          id_reg[i] <= (i + 1 < Slots) ? id_reg[i+1] : '0;
          moved_reg[i] <= (i + 1 < Slots) ? moved_reg[i+1] || move[i+1] : 1'b0;
        end else begin
          age_reg[i]   <= next_age[i];
          moved_reg[i] <= moved_reg[i] || move[i];
        end
        if (push && 3'(i) == count_reg - 3'(pop)) begin
          age_reg[i] <= TimeW'(offset) + 1'b1;
          id_reg[i] <= sched_id[Lane*32+:32];
          moved_reg[i] <= 1'b0;
        end
      end
      count_reg <= count_reg + 3'(push) - 3'(pop);
    end
  end

  // Previous instance beat of each stream, and whether the lane was valid
  // before it. The first cycle out of reset counts as valid, because the
  // instances leave reset a cycle after the collector.
  localparam int DataW = `BRM_DATA_W;
  localparam int FlagsW = `BRM_FLAGS_W;
  localparam logic [FlagsW-1:0] SubstFlags = FlagsW'((1 << `BRM_FLAG_ERROR) | (1 << `BRM_FLAG_SUBST));

  logic [Streams-1:0] in_valid;
  logic [Streams-1:0] prev_valid_reg;
  logic settle_reg;
  logic prev_any_reg;
  logic [Streams-1:0][31:0] prev_id_reg;
  logic [Streams-1:0][UserW-1:0] prev_user_reg;
  logic [Streams-1:0][DataW-1:0] prev_data_reg;

  assign in_valid = cand_tvalid[Lane*Streams+:Streams];

  always_ff @(posedge clk) begin
    prev_valid_reg <= rst_n ? in_valid : '0;
    settle_reg     <= !rst_n;
    prev_any_reg   <= !rst_n || settle_reg || (|prev_valid_reg);
    for (int p = 0; p < Streams; p++) begin
      prev_id_reg[p]   <= cand_tuser[(Lane*Streams+p)*UserW+:32];
      prev_user_reg[p] <= cand_tuser[(Lane*Streams+p)*UserW+:UserW];
      prev_data_reg[p] <= cand_tdata[(Lane*Streams+p)*DataW+:DataW];
    end
  end

  // Environment. The first cycle is in reset. The distributor starts a slot
  // at least 8 cycles after a reset. A grid point lies at least 60 cycles
  // after the one before it, or 53 to 59 cycles after it with offset 0 for
  // an early lock, and each event moves at most once, so a moved event
  // stays at least 53 cycles behind the one before it. An instance stream is
  // free, so it may stop at any beat, start late or early, or show any id on
  // any beat.
  always_comb begin
    if (!started) assume (!rst_n);
    if (push) begin
      assume (gap_reg >= 7'(Period) + 7'(offset) ||
              (offset == '0 && gap_reg >= 7'(Period - MoveMax)));
      assume (move_ok);
    end
  end

  // Output of the lane against the oldest event
  logic [Streams-1:0] lane_valid;
  logic [Streams-1:0] lane_last;
  logic               head_beat;
  logic               head_last;

  assign lane_valid = out_tvalid[Lane*Streams+:Streams];
  assign lane_last  = out_tlast[Lane*Streams+:Streams];
  assign head_beat  = (count_reg != '0) && (age_reg[0] >= TimeW'(FirstBeat));
  assign head_last  = (count_reg != '0) && (age_reg[0] == TimeW'(LastBeat));

  // Reference of the collector rule, evaluated a cycle ahead of each output
  // beat from the instance beat of the cycle before. The instance sends a
  // moved or skipped event at its old time, up to 7 cycles after the moved
  // due, so neither its beat 0 nor a rise in those cycles is an order
  // error. Beat 0 is forwarded on
  // all streams only if all six show the scheduled id. From beat 1 on, each
  // stream is forwarded while it stays valid with the scheduled id, and from
  // its first miss it sends null words whose flags keep those of its last
  // forwarded beat, plus error and substitution.
  logic                           proc;
  logic                           proc_first;
  logic [Streams-1:0]             beat_ok;
  logic [Streams-1:0]             null_now;
  logic [Streams-1:0]             ok_reg;
  logic [Streams-1:0][FlagsW-1:0] flags_reg;
  logic [Streams-1:0][FlagsW-1:0] kept_flags;
  logic [Streams-1:0][ DataW-1:0] exp_data_reg;
  logic [Streams-1:0][ UserW-1:0] exp_user_reg;
  logic                           exp_subst;
  logic                           exp_order;
  logic                           id_change;
  logic                           rise;
  logic                           moved_due;
  logic [        2:0]             quiet_reg;
  logic                           order_seen_reg;

  assign proc = (count_reg != '0) && (age_reg[0] >= TimeW'(DueAge + 1)) &&
      (age_reg[0] <= TimeW'(LastBeat - 1)) && !skip;
  assign proc_first = (count_reg != '0) && (age_reg[0] == TimeW'(DueAge + 1)) && !skip;
  assign moved_due = skip || (proc_first && moved_reg[0]);

  always_comb begin
    for (int p = 0; p < Streams; p++) begin
      beat_ok[p] = prev_valid_reg[p] && (prev_id_reg[p] == id_reg[0]);
      kept_flags[p] = proc_first ? '0 : flags_reg[p];
    end
    for (int p = 0; p < Streams; p++)
    null_now[p] = proc && (proc_first ? !(&beat_ok) : (!ok_reg[p] || !beat_ok[p]));
    rise = (|prev_valid_reg) && !prev_any_reg && (quiet_reg == '0);
    id_change = proc && !proc_first && (|(ok_reg & prev_valid_reg & ~beat_ok));
    exp_subst = skip || (proc && (|null_now) && (proc_first || (&ok_reg)));
    exp_order = moved_due ? 1'b0 : proc_first ? ((|prev_valid_reg) && !(&beat_ok)) :
        (rise || (id_change && !order_seen_reg));
  end

  // Cycles since the last beat 0 on the output, counted from the output alone
  logic       first_out;
  logic       open_reg;
  logic [6:0] out_since_reg;

  assign first_out = lane_valid[0] && !open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reg     <= 7'(Period);
      out_since_reg <= 7'(Period);
      open_reg      <= 1'b0;
    end else begin
      open_reg <= lane_valid[0] && !lane_last[0];
      since_reg <= (head_beat && age_reg[0] == TimeW'(FirstBeat)) ? 7'd1 :
          (since_reg < 7'(Period)) ? since_reg + 1'b1 : since_reg;
      out_since_reg <= first_out ? 7'd1 : (out_since_reg < 7'(Period)) ? out_since_reg + 1'b1 :
          out_since_reg;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ok_reg         <= '0;
      order_seen_reg <= 1'b0;
      quiet_reg      <= '0;
    end else begin
      ok_reg         <= proc ? ~null_now : '0;
      order_seen_reg <= !proc_first && (order_seen_reg || id_change);
      quiet_reg      <= moved_due ? 3'(MoveMax) : (quiet_reg != '0) ? quiet_reg - 1'b1 : '0;
    end
    for (int p = 0; p < Streams; p++) begin
      if (proc) flags_reg[p] <= null_now[p] ? kept_flags[p] : prev_user_reg[p][UserW-1:32];
      exp_data_reg[p] <= null_now[p] ? '0 : prev_data_reg[p];
      exp_user_reg[p] <= null_now[p] ? {kept_flags[p] | SubstFlags, id_reg[0]} : prev_user_reg[p];
    end
  end

  always_comb begin
    if (started) begin
      // Exactly 48 beats per event at the fixed latency, TLAST on beat 47
      assert (lane_valid == {Streams{head_beat}});
      assert (lane_last == {Streams{head_last}});

      // Beat 0s of the lane at least 60 cycles apart
      if (first_out) assert (out_since_reg >= 7'(Period));

      // Every beat carries the id of its event on every stream, and is the
      // instance's beat or a flagged null word as the rule gives it
      if (head_beat)
        for (int p = 0; p < Streams; p++) begin
          assert (out_tuser[(Lane*Streams+p)*UserW+:32] == id_reg[0]);
          assert (out_tuser[(Lane*Streams+p)*UserW+:UserW] == exp_user_reg[p]);
          assert (out_tdata[(Lane*Streams+p)*DataW+:DataW] == exp_data_reg[p]);
        end

      // The lane counts an event substituted once, at its first null beat or
      // at the due of a skipped event. It counts an order error at a wrong
      // beat 0 of an event that has not moved, at the first id change of an
      // event, and where the instance starts a burst outside beat 0 and
      // outside the 7 cycles after the due of a moved or skipped event.
      if (rst_n) begin
        assert (dut.g_lane[Lane].u_lane.m_subst == exp_subst);
        assert (dut.g_lane[Lane].u_lane.m_order_error == exp_order);
      end
    end
  end

  // Induction lemmas on the schedule queue, beat counter and id registers
  logic [      2:0] ahead;
  logic [TimeW-1:0] queue_age[8];
  logic [      2:0] entry    [8];

  assign ahead = ((count_reg != '0) && (age_reg[0] > TimeW'(DueAge))) ? 3'd1 : 3'd0;

  for (genvar i = 0; i < 8; i++) begin : g_entry
    assign entry[i] = dut.g_lane[Lane].u_lane.rd_ptr_reg + 3'(i);
    assign queue_age[i] = dut.now_reg + TimeW'(DueAge) - dut.g_lane[Lane].u_lane.fifo_due_reg[entry[i]];
  end

  always_comb begin
    if (started) begin
      // Harness queue. Entries are at least 53 cycles apart, and at least 60
      // where the older one is still queued or the newer one has not moved.
      assert (count_reg <= 3'(Slots));
      for (int i = 0; i < Slots; i++)
      if (3'(i) < count_reg) begin
        assert (age_reg[i] >= TimeW'(1) && age_reg[i] <= TimeW'(LastBeat));
        if (i > 0) begin
          assert (age_reg[i-1] >= age_reg[i] + TimeW'(Period - MoveMax));
          if (!moved_reg[i]) assert (age_reg[i-1] >= age_reg[i] + TimeW'(Period));
          if (age_reg[i-1] < TimeW'(DueAge)) assert (age_reg[i-1] >= age_reg[i] + TimeW'(Period));
        end
        if (3'(i) == count_reg - 1'b1)
          assert (gap_reg == ((age_reg[i] < TimeW'(GapMax)) ? 7'(age_reg[i]) : 7'(GapMax)));
      end
      assert (gap_reg >= 7'(1) && gap_reg <= 7'(GapMax));
      if (count_reg == '0) assert (gap_reg >= 7'(Period - HeaderWindow));

      // Last beat 0 against the head. An event in progress sent the last
      // one, and a head still waiting lies at least 53 cycles behind it, or
      // 60 if it has not moved.
      assert (since_reg >= 7'(1) && since_reg <= 7'(Period));
      if (head_beat && age_reg[0] == TimeW'(FirstBeat)) assert (since_reg == 7'(Period));
      if (head_beat && age_reg[0] != TimeW'(FirstBeat))
        assert (since_reg == 7'(age_reg[0] - TimeW'(FirstBeat)));
      if (!head_beat) begin
        assert (since_reg >= 7'(`BRM_OUT_BEATS));
        if (count_reg != '0 && since_reg < 7'(Period))
          assert (age_reg[0] + TimeW'(Period - MoveMax) <= TimeW'(FirstBeat) + TimeW'(since_reg));
        if (count_reg != '0 && since_reg < 7'(Period) && !moved_reg[0])
          assert (age_reg[0] + TimeW'(Period) <= TimeW'(FirstBeat) + TimeW'(since_reg));
      end
      assert (out_since_reg == since_reg);
      assert (open_reg == (head_beat && age_reg[0] != TimeW'(FirstBeat)));

      assert (dut.g_lane[Lane].u_lane.count_reg == 4'(count_reg - ahead));
      assert (dut.g_lane[Lane].u_lane.wr_ptr_reg == dut.g_lane[Lane].u_lane.rd_ptr_reg + dut.g_lane[Lane].u_lane.count_reg[2:0]);
      for (int i = 0; i < Slots - 1; i++)
      if (4'(i) < dut.g_lane[Lane].u_lane.count_reg) begin
        assert (queue_age[i] == age_reg[i+ahead]);
        assert (dut.g_lane[Lane].u_lane.fifo_id_reg[entry[i]] == id_reg[i+ahead]);
        assert (dut.g_lane[Lane].u_lane.fifo_moved_reg[entry[i]] == moved_reg[i+ahead]);
      end

      assert (dut.g_lane[Lane].u_lane.due_reg == ((count_reg != '0) && age_reg[0] == TimeW'(DueAge + 1)));
      assert (dut.g_lane[Lane].u_lane.skip_reg == skip);
      if (dut.g_lane[Lane].u_lane.due_reg) begin
        assert (dut.g_lane[Lane].u_lane.due_id_reg == id_reg[0]);
        assert (dut.g_lane[Lane].u_lane.due_moved_reg == moved_reg[0]);
      end
      assert (dut.g_lane[Lane].u_lane.excuse_reg == quiet_reg);
      assert (dut.g_lane[Lane].u_lane.busy_reg == (head_beat && age_reg[0] != TimeW'(LastBeat)));
      if (dut.g_lane[Lane].u_lane.busy_reg) begin
        assert (dut.g_lane[Lane].u_lane.beat_reg == 6'(age_reg[0] - TimeW'(FirstBeat - 1)));
        assert (dut.g_lane[Lane].u_lane.id_reg == id_reg[0]);
      end
      if (!head_beat)
        assert (dut.g_lane[Lane].u_lane.beat_reg == ((since_reg >= 7'(BeatMax)) ? 6'(BeatMax) : 6'(since_reg + 1'b1)));

      assert (dut.g_lane[Lane].u_lane.cand_valid_reg == prev_valid_reg);
      assert (dut.g_lane[Lane].u_lane.any_valid_reg == prev_any_reg);
      assert (dut.g_lane[Lane].u_lane.stream_ok_reg == ok_reg);
      assert (dut.g_lane[Lane].u_lane.order_seen_reg == order_seen_reg);
      for (int p = 0; p < Streams; p++) begin
        assert (dut.g_lane[Lane].u_lane.cand_user_reg[p*UserW+:UserW] == prev_user_reg[p]);
        assert (dut.g_lane[Lane].u_lane.cand_user_reg[p*UserW+:32] == prev_id_reg[p]);
        assert (dut.g_lane[Lane].u_lane.cand_data_reg[p*DataW+:DataW] == prev_data_reg[p]);
        assert (dut.g_lane[Lane].u_lane.match_reg[p] ==
                (prev_valid_reg[p] && prev_id_reg[p] == dut.g_lane[Lane].u_lane.due_id_reg));
        assert (dut.g_lane[Lane].u_lane.same_reg[p] ==
                (prev_valid_reg[p] && prev_id_reg[p] == dut.g_lane[Lane].u_lane.id_reg));
        if (dut.g_lane[Lane].u_lane.busy_reg)
          assert (dut.g_lane[Lane].u_lane.flags_reg[p*FlagsW+:FlagsW] == flags_reg[p]);
        if (dut.g_lane[Lane].u_lane.busy_reg && dut.g_lane[Lane].u_lane.stream_ok_reg[p])
          assert (dut.g_lane[Lane].u_lane.out_user_reg[p*UserW+:32] == dut.g_lane[Lane].u_lane.id_reg);
      end
    end
  end

endmodule
`default_nettype wire
