`default_nettype none
`include "brm_defs.vh"

// Directed tests of the time-multiplex collector
module tb_tm_collector;

  localparam int N_LANES = `BRM_N_INST;
  localparam int N_STREAMS = `BRM_N_STREAMS;
  localparam int N_OUT = N_LANES * N_STREAMS;
  localparam int BEATS = `BRM_OUT_BEATS;
  localparam int DUE = `BRM_T_OUT_FIRST;
  localparam int D_OUT = `BRM_D_OUT;
  localparam int MAX_CYCLES = 4000;
  localparam int PERIOD = `BRM_EVENT_PERIOD;
  localparam int MOVE_MAX = 7;
  localparam int WATCHDOG = 100000;
  localparam logic [15:0] SUBST_FLAGS = (16'd1 << `BRM_FLAG_ERROR) | (16'd1 << `BRM_FLAG_SUBST);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [N_LANES-1:0] s_sched_valid;
  logic [N_LANES*32-1:0] s_sched_id;
  logic [N_LANES*3-1:0] s_sched_offset;
  logic [N_OUT*64-1:0] s_cand_tdata;
  logic [N_OUT-1:0] s_cand_tvalid;
  logic [N_OUT-1:0] s_cand_tlast;
  logic [N_OUT*48-1:0] s_cand_tuser;
  wire [N_OUT*64-1:0] m_tdata;
  wire [N_OUT-1:0] m_tvalid;
  wire [N_OUT-1:0] m_tlast;
  wire [N_OUT*48-1:0] m_tuser;
  wire ev_subst;
  wire ev_order_error;

  brm_tm_collector dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_sched_valid     (s_sched_valid),
      .s_sched_id        (s_sched_id),
      .s_sched_offset    (s_sched_offset),
      .s_cand_tdata      (s_cand_tdata),
      .s_cand_tvalid     (s_cand_tvalid),
      .s_cand_tlast      (s_cand_tlast),
      .s_cand_tuser      (s_cand_tuser),
      .m_axis_cand_tdata (m_tdata),
      .m_axis_cand_tvalid(m_tvalid),
      .m_axis_cand_tlast (m_tlast),
      .m_axis_cand_tuser (m_tuser),
      .ev_subst          (ev_subst),
      .ev_order_error    (ev_order_error)
  );

  // Stimulus and expected outputs by cycle
  bit sched_valid[MAX_CYCLES][N_LANES];
  int sched_id[MAX_CYCLES][N_LANES];
  int sched_offset[MAX_CYCLES][N_LANES];
  bit inst_valid[MAX_CYCLES][N_OUT];
  logic [63:0] inst_data[MAX_CYCLES][N_OUT];
  logic [47:0] inst_user[MAX_CYCLES][N_OUT];
  bit exp_valid[MAX_CYCLES][N_OUT];
  logic [63:0] exp_data[MAX_CYCLES][N_OUT];
  logic [47:0] exp_user[MAX_CYCLES][N_OUT];
  bit exp_last[MAX_CYCLES][N_OUT];
  bit reset_low[MAX_CYCLES];

  // Beat 0 cycles of the instance as the schedule gives them, for the
  // order-error model
  localparam int DUE_NONE = 0;
  localparam int DUE_SENT = 1;
  localparam int DUE_SKIPPED = 2;
  localparam int DUE_MOVED = 3;
  int due_mark[MAX_CYCLES][N_LANES];
  int due_id[MAX_CYCLES][N_LANES];

  // Loop bounds held in variables so that Verilator keeps the loops rolled
  int lanes = N_LANES;
  int streams = N_STREAMS;
  int outputs = N_OUT;
  int beats = BEATS;

  string case_name;
  bit stop_on_error = 1'b0;
  int n_cases = 0;
  int n_events = 0;
  int n_subst = 0;

  localparam int MODE_DELIVER = 0;
  localparam int MODE_NONE = 1;
  localparam int MODE_WRONG_ID = 2;
  localparam int MODE_DROP = 3;
  localparam int MODE_LATE = 4;
  localparam int MODE_UNMOVED = 5;
  localparam int MODE_CHANGE = 6;

  function automatic void clear_case();
    for (int c = 0; c < MAX_CYCLES; c++) begin
      reset_low[c] = 1'b0;
      for (int s = 0; s < lanes; s++) begin
        sched_valid[c][s] = 1'b0;
        sched_id[c][s] = 0;
        sched_offset[c][s] = 0;
        due_mark[c][s] = DUE_NONE;
        due_id[c][s] = 0;
      end
      for (int o = 0; o < outputs; o++) begin
        inst_valid[c][o] = 1'b0;
        inst_data[c][o]  = 64'd0;
        inst_user[c][o]  = 48'd0;
        exp_valid[c][o]  = 1'b0;
        exp_data[c][o]   = 64'd0;
        exp_user[c][o]   = 48'd0;
        exp_last[c][o]   = 1'b0;
      end
    end
  endfunction

  // Each half is its own draw, because Verilator makes one 64-bit call of
  // {$urandom, $urandom}.
  function automatic logic [63:0] random_word();
    logic [31:0] high;
    logic [31:0] low;
    high = $urandom;
    low  = $urandom;
    return {high, low};
  endfunction

  // Instance output of one event, beat 0 at cycle start
  function automatic void instance_event(int lane, int start, int id, logic [15:0] flags,
                                         int drop_stream = -1, int drop_beat = BEATS);
    for (int b = 0; b < beats; b++) begin
      for (int p = 0; p < streams; p++) begin
        int o = lane * N_STREAMS + p;
        if (start + b >= MAX_CYCLES || (drop_stream >= 0 && (p == drop_stream || drop_stream == N_STREAMS) &&
                                  b >= drop_beat))
          continue;
        inst_valid[start+b][o] = 1'b1;
        inst_data[start+b][o]  = random_word();
        inst_user[start+b][o]  = {flags, id[31:0]};
      end
    end
  endfunction

  // Expected output of the event due at cycle due, from the instance beats
  // already written. Beat 0 decides for every stream, and from beat 1 on a
  // stream is cut at its first beat that is missing or shows another id.
  function automatic bit expect_event(int lane, int due, int id, int reset_at = MAX_CYCLES);
    bit start_ok = 1'b1;
    bit whole = 1'b1;
    for (int q = 0; q < streams; q++) begin
      int stream_index = lane * N_STREAMS + q;
      start_ok &= inst_valid[due][stream_index] && inst_user[due][stream_index][31:0] == id[31:0];
    end
    for (int p = 0; p < streams; p++) begin
      int o = lane * N_STREAMS + p;
      bit forward = start_ok;
      logic [15:0] cut_flags = 16'd0;
      for (int b = 0; b < beats; b++) begin
        int c = due + D_OUT + b;
        if (c >= reset_at || c >= MAX_CYCLES) break;
        if (forward && !(inst_valid[due+b][o] && inst_user[due+b][o][31:0] == id[31:0])) begin
          forward   = 1'b0;
          cut_flags = inst_user[due+b-1][o][47:32];
        end
        whole &= forward;
        exp_valid[c][o] = 1'b1;
        exp_last[c][o]  = (b == BEATS - 1);
        exp_data[c][o]  = forward ? inst_data[due+b][o] : 64'd0;
        exp_user[c][o]  = forward ? inst_user[due+b][o] : {cut_flags | SUBST_FLAGS, id[31:0]};
      end
    end
    return whole;
  endfunction

  function automatic logic [15:0] event_flags();
    return
        16'(($urandom_range(0, 1) << `BRM_FLAG_EPOCH) | ($urandom_range(0, 1) << `BRM_FLAG_TRUNC));
  endfunction

  // One scheduled event: schedule, instance behaviour and the expected output
  // written from the rules of the collector
  function automatic void add_event(int lane, int cycle, int id, int offset, int mode,
                                    int other = 0, int reset_at = MAX_CYCLES);
    int due = cycle - offset + DUE;
    logic [15:0] flags = event_flags();
    sched_valid[cycle][lane] = 1'b1;
    sched_id[cycle][lane] = id;
    sched_offset[cycle][lane] = offset;
    case (mode)
      MODE_DELIVER: instance_event(lane, due, id, flags);
      MODE_WRONG_ID: instance_event(lane, due, other, flags);
      MODE_DROP: instance_event(lane, due, id, flags, other % 8, other / 8);
      MODE_LATE: instance_event(lane, due + other, id, flags);
      default: ;
    endcase
    void'(expect_event(lane, due, id, reset_at));
  endfunction

  function automatic void reset_cycles(int first, int last);
    for (int c = first; c <= last; c++) reset_low[c] = 1'b1;
  endfunction

  task automatic run_case(int n_cycles, int exp_subst, int exp_order);
    int subst = 0;
    int order = 0;
    int events = 0;
    int exp_events = 0;
    int mismatches = 0;

    for (int c = 0; c < MAX_CYCLES; c++) begin
      for (int s = 0; s < lanes; s++) exp_events += exp_last[c][s*N_STREAMS];
    end

    for (int c = 0; c < n_cycles; c++) begin
      // Inputs
      @(negedge clk);
      rst_n = !reset_low[c];
      for (int s = 0; s < lanes; s++) begin
        s_sched_valid[s] = sched_valid[c][s];
        s_sched_id[s*32+:32] = sched_id[c][s];
        s_sched_offset[s*3+:3] = sched_offset[c][s][2:0];
      end
      for (int o = 0; o < outputs; o++) begin
        s_cand_tvalid[o] = inst_valid[c][o];
        s_cand_tdata[o*64+:64] = inst_data[c][o];
        s_cand_tuser[o*48+:48] = inst_user[c][o];
        s_cand_tlast[o] = 1'b0;
      end

      // Outputs
      #1;
      for (int o = 0; o < outputs; o++) begin
        logic beat_differs = m_tdata[o*64+:64] !== exp_data[c][o] ||
            m_tuser[o*48+:48] !== exp_user[c][o] || m_tlast[o] !== exp_last[c][o];
        if (m_tvalid[o] !== exp_valid[c][o] || (exp_valid[c][o] && beat_differs)) begin
          // Every mismatch of the case is counted and the first few are listed
          mismatches++;
          if (mismatches <= 12)
            $display(
                "MISMATCH %s: cycle %0d lane %0d stream %0d: expected valid %0b data %h user %h last %0b, got valid %0b data %h user %h last %0b",
                case_name,
                c,
                o / N_STREAMS,
                o % N_STREAMS,
                exp_valid[c][o],
                exp_data[c][o],
                exp_user[c][o],
                exp_last[c][o],
                m_tvalid[o],
                m_tdata[o*64+:64],
                m_tuser[o*48+:48],
                m_tlast[o]
            );
          if (stop_on_error) $fatal(1, "%s: stopped at the first mismatch", case_name);
        end
        if (o % N_STREAMS == 0 && m_tvalid[o] && m_tlast[o]) events++;
      end
      subst += ev_subst;
      order += ev_order_error;
    end

    if (mismatches != 0) $fatal(1, "%s: %0d output beats differ", case_name, mismatches);
    if (subst != exp_subst || order != exp_order || events != exp_events) begin
      $fatal(1, "%s: expected %0d events, %0d substituted, %0d order errors, got %0d, %0d, %0d",
             case_name, exp_events, exp_subst, exp_order, events, subst, order);
    end
    $display("%s: %0d events, %0d substituted, %0d order errors", case_name, events, subst, order);
    n_cases++;
    n_events += events;
    n_subst += subst;
  endtask

  function automatic int grid(int lane, int n);
    return 20 + 10 * lane + 60 * n;
  endfunction

  // Cases
  task automatic case_forward();
    case_name = "events forwarded on all lanes";
    clear_case();
    reset_cycles(0, 4);
    for (int n = 0; n < 15; n++) begin
      for (int s = 0; s < lanes; s++) begin
        int offset = $urandom_range(0, 7);
        add_event(s, grid(s, n) + offset, 1000 + s + 6 * n, offset, MODE_DELIVER);
      end
    end
    run_case(grid(5, 15) + DUE + 60, 0, 0);
  endtask

  task automatic case_errors();
    case_name = "missing, wrong id, dropped and late events";
    clear_case();
    reset_cycles(0, 4);
    for (int n = 0; n < 8; n++) begin
      for (int s = 0; s < lanes; s++) begin
        add_event(s, grid(s, n) + 2, 50 + s + 6 * n, 2, MODE_DELIVER);
      end
    end

    // Lane 0 event 8 never comes, lane 1 event 8 has another id
    add_event(0, grid(0, 8), 98, 0, MODE_NONE);
    add_event(1, grid(1, 8) + 3, 99, 3, MODE_WRONG_ID, 12345);

    // Lane 2 stream 4 stops at beat 20, lane 3 stops on every stream at beat 40.
    // Both are cut short and count once each.
    add_event(2, grid(2, 8) + 1, 100, 1, MODE_DROP, 20 * 8 + 4);
    add_event(3, grid(3, 8) + 7, 101, 7, MODE_DROP, 40 * 8 + N_STREAMS);

    // Lane 4 starts one cycle late
    add_event(4, grid(4, 8), 102, 0, MODE_LATE, 1);
    add_event(5, grid(5, 8), 103, 0, MODE_DELIVER);
    for (int n = 9; n < 12; n++) begin
      for (int s = 0; s < lanes; s++) begin
        add_event(s, grid(s, n) + 5, 50 + s + 6 * n, 5, MODE_DELIVER);
      end
    end

    // Lane 5 sends an event nobody scheduled
    instance_event(5, grid(5, 12) + DUE, 777, 16'd0);
    run_case(grid(5, 12) + DUE + 60, 5, 3);
  endtask

  task automatic case_cut();
    int lane3_due;
    int o;
    case_name = "events cut short at their first and last beats";
    clear_case();
    reset_cycles(0, 4);
    for (int n = 0; n < 3; n++) begin
      for (int s = 0; s < lanes; s++)
      add_event(s, grid(s, n) + 3, 200 + s + 6 * n, 3, MODE_DELIVER);
    end

    // Every stream stops at beat 1 on lane 0 and at beat 47 on lane 4, one
    // stream stops at beat 47 on lane 1 and at beat 1 on lane 2
    add_event(0, grid(0, 3), 300, 0, MODE_DROP, 1 * 8 + N_STREAMS);
    add_event(1, grid(1, 3) + 6, 301, 6, MODE_DROP, 47 * 8 + 0);
    add_event(2, grid(2, 3) + 2, 302, 2, MODE_DROP, 1 * 8 + 2);
    add_event(4, grid(4, 3) + 7, 304, 7, MODE_DROP, 47 * 8 + N_STREAMS);
    add_event(5, grid(5, 3) + 1, 305, 1, MODE_DELIVER);

    // Lane 3 loses stream 1 at beat 10 and stream 4 at beat 30, and still counts once
    add_event(3, grid(3, 3) + 4, 303, 4, MODE_DROP, 10 * 8 + 1);
    lane3_due = grid(3, 3) + DUE;
    o = 3 * N_STREAMS + 4;
    for (int b = 30; b < beats; b++) begin
      inst_valid[lane3_due+b][o] = 1'b0;
      exp_data[lane3_due+D_OUT+b][o] = 64'd0;
      exp_user[lane3_due+D_OUT+b][o] = {inst_user[lane3_due][o][47:32] | SUBST_FLAGS, 32'd303};
    end

    for (int n = 4; n < 7; n++) begin
      for (int s = 0; s < lanes; s++)
      add_event(s, grid(s, n) + 5, 200 + s + 6 * n, 5, MODE_DELIVER);
    end
    run_case(grid(5, 7) + DUE + 60, 5, 0);
  endtask

  // Stream p of the lane, or all six for N_STREAMS, shows id on beats first to last
  function automatic void change_id(int lane, int stream, int due, int first, int last, int id);
    for (int p = 0; p < streams; p++) begin
      if (stream != N_STREAMS && p != stream) continue;
      for (int b = first; b <= last; b++) inst_user[due+b][lane*N_STREAMS+p][31:0] = id[31:0];
    end
  endfunction

  function automatic int lane_id(int lane, int n);
    return 400 + lane + 6 * n;
  endfunction

  // Events 0 to 5 on every lane, beat 0 of event 3 due at due[lane]
  function automatic void id_change_background(ref int due[N_LANES]);
    for (int n = 0; n < 6; n++) begin
      for (int s = 0; s < lanes; s++) add_event(s, grid(s, n) + 2, lane_id(s, n), 2, MODE_DELIVER);
    end
    for (int s = 0; s < lanes; s++) due[s] = grid(s, 3) + DUE;
  endfunction

  task automatic case_id_one_stream();
    int due[N_LANES];
    int o;
    case_name = "event id changed mid-event on one stream";
    clear_case();
    reset_cycles(0, 4);
    id_change_background(due);

    // Lane 0 stream 2 shows the next event's id from beat 1 on
    change_id(0, 2, due[0], 1, BEATS - 1, lane_id(0, 4));

    // Lane 1 stream 5 shows another id on beat 24 alone and stays cut
    change_id(1, 5, due[1], 24, 24, 32'h8000_0001);

    // Lane 2 stream 0 shows another id on beat 47 alone
    change_id(2, 0, due[2], BEATS - 1, BEATS - 1, 0);

    // Lane 3 stream 3 changes its flags on beat 16 and its id from beat 17
    // on, so the null beats must carry the flags of beat 16
    o = 3 * N_STREAMS + 3;
    inst_user[due[3]+16][o][32+`BRM_FLAG_PLAYBACK] = ~inst_user[due[3]+16][o][32+`BRM_FLAG_PLAYBACK];
    change_id(3, 3, due[3], 17, BEATS - 1, lane_id(3, 2));

    // Lane 4 stream 1 stops at beat 10 and comes back at beat 12 with
    // another id. It was cut at beat 10, so the id is no order error.
    o = 4 * N_STREAMS + 1;
    inst_valid[due[4]+10][o] = 1'b0;
    inst_valid[due[4]+11][o] = 1'b0;
    change_id(4, 1, due[4], 12, BEATS - 1, 32'h0000_0777);

    // Lanes 0 to 4 expect the changed beats, lane 5 is delivered whole
    for (int s = 0; s < lanes - 1; s++) void'(expect_event(s, due[s], lane_id(s, 3)));
    run_case(grid(5, 6) + DUE + 60, 5, 4);
  endtask

  task automatic case_id_all_streams();
    int due[N_LANES];
    case_name = "event id changed mid-event on all six streams";
    clear_case();
    reset_cycles(0, 4);
    id_change_background(due);

    // Lanes 0 to 2 change the id on every stream at beat 1, 24 and 47
    change_id(0, N_STREAMS, due[0], 1, BEATS - 1, lane_id(0, 4));
    change_id(1, N_STREAMS, due[1], 24, BEATS - 1, 32'hFFFF_FFFF);
    change_id(2, N_STREAMS, due[2], BEATS - 1, BEATS - 1, lane_id(2, 2));

    // Lane 3 changes stream 0 at beat 5, streams 1 and 2 at beat 20 and
    // streams 3 to 5 at beat 40, which is one order error for the event
    change_id(3, 0, due[3], 5, BEATS - 1, 1);
    for (int p = 1; p <= 2; p++) change_id(3, p, due[3], 20, BEATS - 1, 2);
    for (int p = 3; p < N_STREAMS; p++) change_id(3, p, due[3], 40, BEATS - 1, 3);

    // Lane 4 stream 2 stops at beat 8 and stream 5 changes its id at beat 33
    for (int b = 8; b < beats; b++) inst_valid[due[4]+b][4*N_STREAMS+2] = 1'b0;
    change_id(4, 5, due[4], 33, BEATS - 1, lane_id(4, 4));

    // Lane 5 shows another id on beat 0 alone, so the event is substituted
    // whole and the correct ids of beats 1 to 47 change nothing
    change_id(5, N_STREAMS, due[5], 0, 0, lane_id(5, 2));

    for (int s = 0; s < lanes; s++) void'(expect_event(s, due[s], lane_id(s, 3)));
    run_case(grid(5, 6) + DUE + 60, 6, 6);
  endtask

  // Fourteen events per lane around a reset
  task automatic schedule_across_reset(int reset_first, int reset_last, int silent_from);
    for (int n = 0; n < 14; n++) begin
      for (int s = 0; s < lanes; s++) begin
        int cycle = grid(s, n) + 4;
        if (cycle >= reset_first && cycle <= reset_last) continue;
        if (cycle < reset_first) begin
          // The instance is reset too, so its beats stop with the reset
          int due = cycle - 4 + DUE;
          if (due < reset_first) begin
            add_event(s, cycle, 10 + s + 6 * n, 4, MODE_DELIVER, 0, reset_first + 1);
            for (int c = silent_from; c < MAX_CYCLES; c++) begin
              for (int p = 0; p < streams; p++) inst_valid[c][s*N_STREAMS+p] = 1'b0;
            end
          end else begin
            sched_valid[cycle][s] = 1'b1;
            sched_id[cycle][s] = 10 + s + 6 * n;
            sched_offset[cycle][s] = 4;
          end
        end else begin
          add_event(s, cycle, 10 + s + 6 * n, 4, MODE_DELIVER);
        end
      end
    end
  endtask

  task automatic case_reset();
    int reset_first = grid(0, 6) + DUE + 20;
    int reset_last = reset_first + 6;
    case_name = "reset in the middle of an event";
    clear_case();
    reset_cycles(0, 4);
    reset_cycles(reset_first, reset_last);
    schedule_across_reset(reset_first, reset_last, reset_first);
    run_case(grid(5, 14) + DUE + 60, 0, 0);
  endtask

  // The instances leave reset a cycle after the collector, so after a
  // one-cycle reset their beats go on for one more cycle. That beat is no
  // order error.
  task automatic case_short_reset();
    int reset_at = grid(0, 6) + DUE + 20;
    case_name = "one-cycle reset in the middle of an event";
    clear_case();
    reset_cycles(0, 4);
    reset_cycles(reset_at, reset_at);
    schedule_across_reset(reset_at, reset_at, reset_at + 2);
    run_case(grid(5, 14) + DUE + 60, 0, 0);
  endtask

  // Events with grid moves. A push can move events scheduled before it, so
  // the events of a case are collected first and settled lane by lane in
  // push order.
  typedef struct {
    int lane;
    int cycle;
    int id;
    int offset;
    int mode;
    int other;
    int due;
    bit moved;
    bit skipped;
    bit lost;
  } planned_t;

  planned_t plan[$];
  int plan_reset_first;
  int plan_reset_last;
  int plan_subst;
  int plan_moved;
  int plan_skipped;

  function automatic void plan_event(int lane, int cycle, int id, int offset,
                                     int mode = MODE_DELIVER, int other = 0);
    planned_t e;
    e.lane = lane;
    e.cycle = cycle;
    e.id = id;
    e.offset = offset;
    e.mode = mode;
    e.other = other;
    e.due = cycle - offset + DUE;
    e.moved = 1'b0;
    e.skipped = 1'b0;
    e.lost = 1'b0;
    plan.push_back(e);
  endfunction

  // Final due cycles. At every push each still-queued event of rank r (1 for
  // the newest) that falls due under 60 * r cycles before the new event is
  // moved to exactly 60 * r cycles before it, and an event due under 60
  // cycles after the last event sent on its lane is skipped.
  function automatic void settle_moves(int lane);
    int index[$];
    bit any_sent = 1'b0;
    int last_sent = 0;
    int last_due = 0;

    for (int i = 0; i < plan.size(); i++) if (plan[i].lane == lane) index.push_back(i);

    for (int n = 0; n < index.size(); n++) begin
      int t = plan[index[n]].cycle;
      int due = plan[index[n]].due;
      int rank = 0;
      if (n > 0 && plan[index[n-1]].cycle >= t)
        $fatal(1, "%s: lane %0d pushes out of order at cycle %0d", case_name, lane, t);
      for (int m = n - 1; m >= 0; m--) begin
        int i = index[m];
        if (plan[i].due <= t || (t > plan_reset_last && plan[i].cycle < plan_reset_first)) break;
        rank++;
        if (due - plan[i].due < PERIOD * rank) begin
          plan[i].due   = due - PERIOD * rank;
          plan[i].moved = 1'b1;
          if (plan[i].due < t + 8)
            $fatal(
                1,
                "%s: lane %0d push at cycle %0d moves an event too close to its due",
                case_name,
                lane,
                t
            );
        end
      end
    end

    // The reset empties the queue and forgets the last beat 0. The cases
    // place it where the lane sends nothing.
    for (int n = 0; n < index.size(); n++) begin
      int i = index[n];
      if (plan[i].cycle < plan_reset_first && plan[i].due + D_OUT + BEATS > plan_reset_first) begin
        if (plan[i].due + D_OUT <= plan_reset_first)
          $fatal(1, "%s: lane %0d sends at the reset", case_name, lane);
        plan[i].lost = 1'b1;
        continue;
      end
      if (plan[i].cycle > plan_reset_last && any_sent && last_sent < plan_reset_first)
        any_sent = 1'b0;

      // The distributor moves the grid by at most 7 cycles and only once
      // for an event, so due cycles stay at least 53 apart
      if (n > 0 && plan[i].due - last_due < PERIOD - MOVE_MAX)
        $fatal(
            1,
            "%s: lane %0d events at %0d and %0d are not what the distributor sends",
            case_name,
            lane,
            last_due,
            plan[i].due
        );
      last_due = plan[i].due;
      if (any_sent && plan[i].due - last_sent < PERIOD) begin
        plan[i].skipped = 1'b1;
      end else begin
        any_sent  = 1'b1;
        last_sent = plan[i].due;
      end
    end
  endfunction

  // Schedule, instance beats and expected output of the settled events
  function automatic void settle_plan();
    plan_subst   = 0;
    plan_moved   = 0;
    plan_skipped = 0;
    for (int s = 0; s < lanes; s++) settle_moves(s);

    foreach (plan[i]) begin
      int lane = plan[i].lane;
      int due = plan[i].due;
      int other = plan[i].other;
      logic [15:0] flags = event_flags();
      sched_valid[plan[i].cycle][lane] = 1'b1;
      sched_id[plan[i].cycle][lane] = plan[i].id;
      sched_offset[plan[i].cycle][lane] = plan[i].offset;
      if (plan[i].lost) continue;
      due_mark[due][lane] = plan[i].skipped ? DUE_SKIPPED : plan[i].moved ? DUE_MOVED : DUE_SENT;
      due_id[due][lane]   = plan[i].id;
      plan_moved += plan[i].moved;
      plan_skipped += plan[i].skipped;
      case (plan[i].mode)
        MODE_DELIVER: instance_event(lane, due, plan[i].id, flags);
        MODE_WRONG_ID: instance_event(lane, due, other, flags);
        MODE_DROP: instance_event(lane, due, plan[i].id, flags, other % 8, other / 8);
        MODE_LATE: instance_event(lane, due + other, plan[i].id, flags);
        MODE_UNMOVED: instance_event(lane, plan[i].cycle - plan[i].offset + DUE, plan[i].id, flags);
        MODE_CHANGE: begin
          instance_event(lane, due, plan[i].id, flags);
          change_id(lane, other % 8, due, other / 8, BEATS - 1, plan[i].id ^ 32'h0000_0100);
        end
        default: ;
      endcase
    end

    // Expected output after every instance beat is in place
    foreach (plan[i]) begin
      if (plan[i].lost) continue;
      if (plan[i].skipped) plan_subst++;
      else if (!expect_event(plan[i].lane, plan[i].due, plan[i].id)) plan_subst++;
    end
  endfunction

  // Order errors by the rules of the collector, from the instance beats and
  // the beat 0 cycles of the schedule. The instance sends a moved or skipped
  // event at its old time, up to 7 cycles after its moved due, so neither
  // the beat 0 of such an event nor a rise in the 7 cycles after it counts.
  function automatic int model_order(int n_cycles);
    int count = 0;
    for (int s = 0; s < lanes; s++) begin
      int beat = -1;
      int id = 0;
      int quiet_end = -1;
      bit seen = 1'b0;
      bit forward[N_STREAMS];
      for (int c = 1; c < n_cycles; c++) begin
        bit any = 1'b0;
        bit any_before = reset_low[c-1];
        bit all_ok = 1'b1;
        bit pulse;

        if (reset_low[c]) begin
          beat = -1;
          continue;
        end
        if (beat >= 0) beat = (beat == BEATS - 1) ? -1 : beat + 1;
        for (int p = 0; p < streams; p++) begin
          any |= inst_valid[c][s*N_STREAMS+p];
          any_before |= inst_valid[c-1][s*N_STREAMS+p];
        end
        pulse = any && !any_before && c > quiet_end;

        if (due_mark[c][s] == DUE_SENT || due_mark[c][s] == DUE_MOVED) begin
          beat = 0;
          id   = due_id[c][s];
          seen = 1'b0;
          for (int p = 0; p < streams; p++)
          all_ok &= inst_valid[c][s*N_STREAMS+p] && inst_user[c][s*N_STREAMS+p][31:0] == id[31:0];
          for (int p = 0; p < streams; p++) forward[p] = all_ok;
          pulse = any && !all_ok;
          if (due_mark[c][s] == DUE_MOVED) begin
            pulse = 1'b0;
            quiet_end = c + MOVE_MAX;
          end
        end else if (due_mark[c][s] == DUE_SKIPPED) begin
          pulse = 1'b0;
          quiet_end = c + MOVE_MAX;
        end else if (beat > 0) begin
          bit change = 1'b0;
          for (int p = 0; p < streams; p++) begin
            int o = s * N_STREAMS + p;
            if (forward[p] && !(inst_valid[c][o] && inst_user[c][o][31:0] == id[31:0])) begin
              change |= inst_valid[c][o];
              forward[p] = 1'b0;
            end
          end
          if (change && !seen) pulse = 1'b1;
          seen |= change;
        end
        count += pulse;
      end
    end
    return count;
  endfunction

  // Settle the plan, check the counts that the case states against the
  // model, and run it
  task automatic run_plan(int n_cycles, int exp_subst = -1, int exp_order = -1);
    int order;
    settle_plan();
    order = model_order(n_cycles);
    if ((exp_subst >= 0 && exp_subst != plan_subst) || (exp_order >= 0 && exp_order != order))
      $fatal(
          1,
          "%s: the case expects %0d substituted and %0d order errors, the model %0d and %0d",
          case_name,
          exp_subst,
          exp_order,
          plan_subst,
          order
      );
    $display("%s: %0d events planned, %0d moved, %0d skipped", case_name, plan.size(), plan_moved,
             plan_skipped);
    run_case(n_cycles, plan_subst, order);
  endtask

  function automatic void start_plan(string name);
    case_name = name;
    clear_case();
    plan.delete();
    plan_reset_first = MAX_CYCLES;
    plan_reset_last  = MAX_CYCLES;
    reset_cycles(0, 4);
  endfunction

  // Each lane runs five rounds: an event on time, a late lock and up to
  // three more events on the late grid, then an early lock 1 to 7 cycles
  // before the late grid point. The early lock moves every late event still
  // queued by that much. Every other moved event is sent by the instance at
  // its old time, so it is substituted, and its late start is no order error.
  task automatic case_grid_moves();
    int unmoved = 0;
    int last = 0;
    start_plan("early locks 1 to 7 cycles early after 1 to 4 late events");
    for (int s = 0; s < lanes; s++) begin
      int t = 20 + 10 * s;
      int id = 600 + s;
      for (int r = 0; r < 5; r++) begin
        int combo = (s * 5 + r) % 28;
        int late = combo % 7 + 1;
        int run = combo / 7 + 1;
        int offset = r % 3;

        // On time
        plan_event(s, t + offset, id, offset);
        id += 6;
        t += PERIOD;

        // Late lock and late run
        for (int j = 0; j < run; j++) begin
          int mode = ((j + r + s) % 2 == 1) ? MODE_UNMOVED : MODE_DELIVER;
          int late_offset = (j == 0) ? 0 : (j + r) % 3;
          plan_event(s, t + late + late_offset, id, late_offset, mode);
          unmoved += (mode == MODE_UNMOVED);
          id += 6;
          t += PERIOD;
        end

        // Early lock
        plan_event(s, t, id, 0);
        id += 6;
        t += PERIOD;
      end
      plan_event(s, t, id, 0);
      last = (t > last) ? t : last;
    end
    run_plan(last + DUE + PERIOD, unmoved, 0);
  endtask

  // Only the queued events move, however many the late grid carried, and
  // events before the late lock stay. Lane 0 moves one of two late events,
  // lane 1 three of eight after two empty periods, lane 2 two of four. Lanes
  // 3 to 5 stay on their late grid, and an event there that follows a
  // normal one exactly 60 cycles later moves nothing.
  task automatic case_long_late_runs();
    int last = 0;
    start_plan("late runs longer than the queue");
    for (int s = 0; s < lanes; s++) begin
      int t = 20 + 10 * s;
      int id = 700 + s;
      int late = s + 1;
      bit run[];
      case (s)
        0: run = '{1, 0, 0, 0, 0, 1};
        1: run = '{1, 1, 1, 1, 1, 0, 0, 1, 1, 1};
        2: run = '{1, 1, 0, 0, 0, 0, 1, 1};
        default: run = '{1, 1, 1};
      endcase

      plan_event(s, t, id, 0);
      id += 6;
      t += PERIOD;
      foreach (run[j]) begin
        if (run[j]) plan_event(s, t + late, id, 0);
        id += 6;
        t += PERIOD;
      end
      if (s < 3) begin
        plan_event(s, t, id, 0);
        id += 6;
        t += PERIOD;
        plan_event(s, t, id, 0);
      end else begin
        plan_event(s, t + late, id, 0);
      end
      last = (t > last) ? t : last;
    end
    run_plan(last + DUE + PERIOD, 0, 0);
  endtask

  // A late run of five or more events has four of them queued at the early
  // lock, and the oldest of those falls under 60 cycles after the last event
  // sent. Lanes 4 and 5 skip in the same cycle, and lane 5 skips twice. The
  // instance sends the skipped event at its moved time, except on lane 2,
  // which sends nothing, and lane 3, which sends it at its old time.
  task automatic case_spacing();
    int last = 0;
    int skips = 0;
    start_plan("moved event under 60 cycles after the last beat 0");
    for (int s = 0; s < lanes; s++) begin
      int run_events[6] = '{5, 5, 6, 7, 8, 8};
      int lateness[6] = '{1, 7, 4, 2, 5, 5};
      int t = (s < 5) ? 20 + 10 * s : 60;
      int id = 800 + s;
      for (int r = 0; r < ((s == 5) ? 2 : 1); r++) begin
        plan_event(s, t, id, 0);
        id += 6;
        t += PERIOD;
        for (int j = 0; j < run_events[s]; j++) begin
          int skipped = (j == run_events[s] - 4);
          int mode = (s == 2 && skipped) ? MODE_NONE : (s == 3 && skipped) ? MODE_UNMOVED :
              MODE_DELIVER;
          plan_event(s, t + lateness[s], id, 0, mode);
          id += 6;
          t += PERIOD;
        end
        plan_event(s, t, id, 0);
        skips++;
        id += 6;
        t += PERIOD;
        plan_event(s, t, id, 0);
        id += 6;
        t += PERIOD;
      end
      last = (t > last) ? t : last;
    end
    run_plan(last + DUE + PERIOD, skips, 0);
  endtask

  // An event on time, a late lock with a run of late events, an early lock
  // that moves them back to the grid, and one more event on time
  function automatic int plan_moved_run(int lane, int t, int id, int late, int modes[],
                                        int others[]);
    plan_event(lane, t, id, 0);
    foreach (modes[j]) begin
      t += PERIOD;
      id += 6;
      plan_event(lane, t + late, id, 0, modes[j], others[j]);
    end
    t += PERIOD;
    id += 6;
    plan_event(lane, t, id, 0);
    t += PERIOD;
    id += 6;
    plan_event(lane, t, id, 0);
    return t;
  endfunction

  // The instance beats of a moved or skipped event rise 8 or more cycles
  // after its moved due, which is one order error each. Lanes 0 to 2 start
  // 8, 9 and 12 cycles late. Lane 3 skips its second late event, whose beats
  // rise 8 cycles after its due. Lane 4 delivers its moved event at the moved
  // due, and stream 2 changes its id at beat 3, which counts as in any
  // event. Lane 5 moves two events by 7, the older rising at 8 and the newer
  // at its old time.
  task automatic case_moved_rise_late();
    int last = 0;
    int t;
    start_plan("moved events whose beats rise 8 or more cycles late");
    t = plan_moved_run(0, 20, 1200, 3, '{MODE_LATE}, '{8});
    last = (t > last) ? t : last;
    t = plan_moved_run(1, 30, 1201, 6, '{MODE_LATE}, '{9});
    last = (t > last) ? t : last;
    t = plan_moved_run(2, 40, 1202, 1, '{MODE_LATE}, '{12});
    last = (t > last) ? t : last;
    t = plan_moved_run(
        3,
        50,
        1203,
        1,
        '{MODE_DELIVER, MODE_LATE, MODE_DELIVER, MODE_DELIVER, MODE_DELIVER},
        '{0, 8, 0, 0, 0}
    );
    last = (t > last) ? t : last;
    t = plan_moved_run(4, 60, 1204, 4, '{MODE_CHANGE}, '{3 * 8 + 2});
    last = (t > last) ? t : last;
    t = plan_moved_run(5, 70, 1205, 7, '{MODE_LATE, MODE_UNMOVED}, '{8, 0});
    last = (t > last) ? t : last;
    run_plan(last + DUE + PERIOD, 7, 6);
  endtask

  // The instance beats of a moved event rise inside the 7 cycles after its
  // moved due, or are wrong at that due, and no order error counts. Lanes 0
  // and 1 send at the old time 1 and 7 cycles late, lane 2 three cycles
  // after the moved due, lane 3 with another id at the moved due, lane 4 two
  // moved events at their old times, and lane 5 at the moved due without
  // stream 2.
  task automatic case_moved_rise_quiet();
    int last = 0;
    int t;
    start_plan("moved events whose beats rise inside 7 cycles");
    t = plan_moved_run(0, 20, 1300, 1, '{MODE_UNMOVED}, '{0});
    last = (t > last) ? t : last;
    t = plan_moved_run(1, 30, 1301, 7, '{MODE_UNMOVED}, '{0});
    last = (t > last) ? t : last;
    t = plan_moved_run(2, 40, 1302, 5, '{MODE_LATE}, '{3});
    last = (t > last) ? t : last;
    t = plan_moved_run(3, 50, 1303, 2, '{MODE_WRONG_ID}, '{32'h0000_0555});
    last = (t > last) ? t : last;
    t = plan_moved_run(4, 60, 1304, 3, '{MODE_UNMOVED, MODE_UNMOVED}, '{0, 0});
    last = (t > last) ? t : last;
    t = plan_moved_run(5, 70, 1305, 4, '{MODE_DROP}, '{0 * 8 + 2});
    last = (t > last) ? t : last;
    run_plan(last + DUE + PERIOD, 7, 0);
  endtask

  // Quiet times of about 512 cycles and more, which the 9-bit time base
  // wraps over. On the even lanes the event after the quiet time is then
  // moved 2 cycles earlier, to 563, 510 and 1052 cycles after the first.
  task automatic case_long_gaps();
    int gaps[6] = '{565, 571, 512, 540, 480, 1054};
    int last = 0;
    start_plan("events after long quiet times");
    for (int s = 0; s < lanes; s++) begin
      int t = 20 + 10 * s;
      plan_event(s, t, 900 + s, 0);
      t += gaps[s];
      plan_event(s, t + 3, 906 + s, 3);
      t += PERIOD;
      t -= (s % 2 == 0) ? 2 : 0;
      plan_event(s, t, 912 + s, 0);
      t += PERIOD;
      plan_event(s, t, 918 + s, 0);
      last = (t > last) ? t : last;
    end
    run_plan(last + DUE + PERIOD, 0, 0);
  endtask

  // A reset after an early lock, while the lane waits for an event that
  // would be skipped, drops the moved events. A late run and an early lock
  // after the reset work as before, with one skip per lane.
  task automatic case_reset_after_move();
    int t0 = 20;
    int last = 0;
    start_plan("reset with moved events queued");
    plan_reset_first = t0 + 362;
    plan_reset_last  = t0 + 364;
    reset_cycles(plan_reset_first, plan_reset_last);
    for (int s = 0; s < lanes; s++) begin
      int late = s % 3 + 1;
      int id = 1100 + s;
      int t = t0;
      for (int r = 0; r < 2; r++) begin
        plan_event(s, t, id, 0);
        id += 6;
        t += PERIOD;
        for (int j = 0; j < 5; j++) begin
          plan_event(s, t + late, id, 0);
          id += 6;
          t += PERIOD;
        end
        plan_event(s, t, id, 0);
        id += 6;
        t += PERIOD;

        // The slot locks again 8 cycles after the reset
        if (r == 0) t = plan_reset_last + 9 + s;
      end
      plan_event(s, t, id, 0);
      last = (t > last) ? t : last;
    end
    run_plan(last + DUE + PERIOD, lanes, 0);
  endtask

  // Instance behaviour of one random event
  function automatic int random_mode(int id, output int other);
    int draw = $urandom_range(0, 99);
    other = 0;
    if (draw < 82) return MODE_DELIVER;
    if (draw < 85) return MODE_NONE;
    if (draw < 88) begin
      other = id ^ int'($urandom_range(1, 255));
      return MODE_WRONG_ID;
    end
    if (draw < 91) begin
      other = $urandom_range(1, BEATS - 1) * 8 + $urandom_range(0, N_STREAMS);
      return MODE_DROP;
    end
    if (draw < 94) begin
      other = $urandom_range(1, 3);
      return MODE_LATE;
    end
    return MODE_UNMOVED;
  endfunction

  function automatic void plan_random(int lane, int cycle, int id, int offset);
    int other;
    int mode = random_mode(id, other);
    plan_event(lane, cycle, id, offset, mode, other);
  endfunction

  // Random traffic per lane as the distributor sends it: events on time or
  // claimed late, empty periods, late locks with runs of up to eight events,
  // early locks back to the grid and relocks after quiet times
  task automatic case_random(int round);
    int limit = MAX_CYCLES - DUE - 2 * BEATS - 2 * PERIOD;
    start_plan($sformatf("random traffic with grid moves, round %0d", round));
    for (int s = 0; s < lanes; s++) begin
      int t = 20 + $urandom_range(0, PERIOD - 1);
      int id = $urandom_range(0, 1 << 30);
      int late = 0;
      int run_left = 0;

      plan_random(s, t, id, 0);
      forever begin
        int draw = $urandom_range(0, 99);
        int offset = (draw < 60) ? 0 : $urandom_range(0, 7);
        id += 6;
        t += PERIOD;
        if (late == 0 && draw < 3) begin
          t += PERIOD * $urandom_range(1, 9) + $urandom_range(0, PERIOD - 1);
          if (t > limit) break;
          plan_random(s, t, id, 0);
        end else if (t + 2 * PERIOD > limit) begin
          break;
        end else if (late == 0) begin
          if (draw < 13) begin
            continue;
          end else if (draw < 30) begin
            late = $urandom_range(1, 7);
            run_left = $urandom_range(0, 7);
            plan_random(s, t + late, id, 0);
          end else begin
            plan_random(s, t + offset, id, offset);
          end
        end else if (run_left > 0) begin
          run_left--;
          if (draw < 8) continue;
          plan_random(s, t + late + offset, id, offset);
        end else begin
          plan_random(s, t, id, 0);
          late = 0;
        end
      end
    end

    // Settle the moves and spacing first, so that a skipped event gets an
    // instance that sends it at its moved time, at its old time or not at all
    for (int s = 0; s < lanes; s++) settle_moves(s);
    foreach (plan[i]) begin
      if (plan[i].skipped && plan[i].mode != MODE_NONE && plan[i].mode != MODE_UNMOVED)
        plan[i].mode = MODE_DELIVER;
      plan[i].due = plan[i].cycle - plan[i].offset + DUE;
      plan[i].moved = 1'b0;
      plan[i].skipped = 1'b0;
    end
    run_plan(MAX_CYCLES);
  endtask

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    void'($urandom(32'h7C01_0002));
    stop_on_error = $test$plusargs("stop_on_error");
    s_sched_valid = '0;
    s_sched_id = '0;
    s_sched_offset = '0;
    s_cand_tvalid = '0;
    s_cand_tlast = '0;
    s_cand_tdata = '0;
    s_cand_tuser = '0;
    case_forward();
    case_errors();
    case_cut();
    case_id_one_stream();
    case_id_all_streams();
    case_reset();
    case_short_reset();
    case_grid_moves();
    case_long_late_runs();
    case_spacing();
    case_long_gaps();
    case_reset_after_move();
    case_moved_rise_late();
    case_moved_rise_quiet();
    for (int round = 0; round < 4; round++) case_random(round);
    $display("TEST PASSED tm_collector: %0d cases, %0d events, %0d substituted", n_cases, n_events,
             n_subst);
    $finish;
  end

endmodule
`default_nettype wire
