// Collector proof harness: grid order, ids and the 48-beat output of one lane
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

  // Beat 0 leaves 250 cycles after the grid point as the schedule gives it
  // (start cycle less offset), the chip's 253 less the distributor's three
  // stages.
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

  // Events of the lane in grid order, each with its age since the grid point
  // and its id. At most five fit in the 298 cycles from a grid point to the
  // last beat, because grid points are at least 60 cycles apart.
  localparam int Slots = 6;
  localparam int DueAge = FirstBeat - 2;

  logic                        push;
  logic [      2:0]            offset;
  logic [      2:0]            count_reg;
  logic [Slots-1:0][TimeW-1:0] age_reg;
  logic [Slots-1:0][     31:0] id_reg;
  logic                        pop;

  assign push = sched_valid[Lane];
  assign offset = sched_offset[Lane*3+:3];
  assign pop = (count_reg != '0) && (age_reg[0] == TimeW'(LastBeat));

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
      gap_reg <= (gap < 7'(Period)) ? gap + 1'b1 : gap;
      for (int i = 0; i < Slots; i++) begin
        if (pop) begin
          age_reg[i] <= (i + 1 < Slots) ? age_reg[i+1] + 1'b1 : '0;
          id_reg[i]  <= (i + 1 < Slots) ? id_reg[i+1] : '0;
        end else begin
          age_reg[i] <= age_reg[i] + 1'b1;
        end
        if (push && 3'(i) == count_reg - 3'(pop)) begin
          age_reg[i] <= TimeW'(offset) + 1'b1;
          id_reg[i]  <= sched_id[Lane*32+:32];
        end
      end
      count_reg <= count_reg + 3'(push) - 3'(pop);
    end
  end

  // Previous instance beat of each stream
  logic [Streams-1:0] in_valid;
  logic [Streams-1:0] prev_valid_reg;
  logic [Streams-1:0][31:0] prev_id_reg;

  assign in_valid = cand_tvalid[Lane*Streams+:Streams];

  always_ff @(posedge clk) begin
    prev_valid_reg <= rst_n ? in_valid : '0;
    for (int p = 0; p < Streams; p++) prev_id_reg[p] <= cand_tuser[(Lane*Streams+p)*UserW+:32];
  end

  // Environment. The first cycle is in reset. The distributor starts a slot
  // at least 8 cycles after a reset, and grid points of one slot are at
  // least 60 cycles apart whatever the offsets. An instance stream keeps its
  // TUSER id while its beats are back to back, and is otherwise free, so it
  // may stop at any beat, start late or early, or show a wrong id.
  always_comb begin
    if (!started) assume (!rst_n);
    if (push) assume (gap_reg >= 7'(Period) + 7'(offset));
    for (int p = 0; p < Streams; p++)
    if (prev_valid_reg[p] && in_valid[p])
      assume (cand_tuser[(Lane*Streams+p)*UserW+:32] == prev_id_reg[p]);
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

  always_comb begin
    if (started) begin
      // Exactly 48 beats per event at the fixed latency, TLAST on beat 47
      assert (lane_valid == {Streams{head_beat}});
      assert (lane_last == {Streams{head_last}});

      // Every beat carries the id of its event on every stream
      if (head_beat)
        for (int p = 0; p < Streams; p++)
        assert (out_tuser[(Lane*Streams+p)*UserW+:32] == id_reg[0]);
    end
  end

  // Induction lemmas: the schedule queue, the beat counter and the id
  // registers of the lane against the events
  logic [      2:0] ahead;
  logic [TimeW-1:0] queue_age[8];
  logic [      2:0] entry    [8];

  assign ahead = ((count_reg != '0) && (age_reg[0] > TimeW'(DueAge))) ? 3'd1 : 3'd0;

  for (genvar i = 0; i < 8; i++) begin : g_entry
    assign entry[i] = dut.g_lane[Lane].rd_ptr_reg + 3'(i);
    assign queue_age[i] = dut.now_reg + TimeW'(DueAge) - dut.g_lane[Lane].fifo_due_reg[entry[i]];
  end

  always_comb begin
    if (started) begin
      assert (count_reg < 3'(Slots));
      for (int i = 0; i < Slots; i++)
      if (3'(i) < count_reg) begin
        assert (age_reg[i] >= TimeW'(1) && age_reg[i] <= TimeW'(LastBeat));
        if (i > 0) assert (age_reg[i-1] >= age_reg[i] + TimeW'(Period));
        if (3'(i) == count_reg - 1'b1)
          assert (gap_reg == ((age_reg[i] < TimeW'(Period)) ? 7'(age_reg[i]) : 7'(Period)));
      end
      assert (gap_reg >= 7'(1) && gap_reg <= 7'(Period));
      if (count_reg == '0) assert (gap_reg >= 7'(Period - HeaderWindow));

      assert (dut.g_lane[Lane].count_reg == 4'(count_reg - ahead));
      assert (dut.g_lane[Lane].wr_ptr_reg == dut.g_lane[Lane].rd_ptr_reg + dut.g_lane[Lane].count_reg[2:0]);
      for (int i = 0; i < Slots - 1; i++)
      if (4'(i) < dut.g_lane[Lane].count_reg) begin
        assert (queue_age[i] == age_reg[i+ahead]);
        assert (dut.g_lane[Lane].fifo_id_reg[entry[i]] == id_reg[i+ahead]);
      end

      assert (dut.g_lane[Lane].due_reg == ((count_reg != '0) && age_reg[0] == TimeW'(DueAge + 1)));
      if (dut.g_lane[Lane].due_reg) assert (dut.g_lane[Lane].due_id_reg == id_reg[0]);
      assert (dut.g_lane[Lane].busy_reg == (head_beat && age_reg[0] != TimeW'(LastBeat)));
      if (dut.g_lane[Lane].busy_reg) begin
        assert (dut.g_lane[Lane].beat_reg == 6'(age_reg[0] - TimeW'(FirstBeat - 1)));
        assert (dut.g_lane[Lane].id_reg == id_reg[0]);
      end

      assert (dut.g_lane[Lane].cand_valid_reg == prev_valid_reg);
      for (int p = 0; p < Streams; p++) begin
        assert (dut.g_lane[Lane].cand_user_reg[p*UserW+:32] == prev_id_reg[p]);
        if (dut.g_lane[Lane].match_reg[p])
          assert (prev_valid_reg[p] && prev_id_reg[p] == dut.g_lane[Lane].due_id_reg);
        if (dut.g_lane[Lane].busy_reg && dut.g_lane[Lane].stream_ok_reg[p])
          assert (dut.g_lane[Lane].out_user_reg[p*UserW+:32] == dut.g_lane[Lane].id_reg);
      end
    end
  end

endmodule
