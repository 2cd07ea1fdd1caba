`default_nettype none
`include "brm_defs.vh"

// Directed tests of the time-multiplex distributor
module tb_tm_distributor;

  localparam int N_LANES = `BRM_N_LANES;
  localparam int N_SLOTS = `BRM_N_SLOTS;
  localparam int N_LINKS = `BRM_N_LINKS;
  localparam int N_OBJ = `BRM_N_OBJ_LINKS;
  localparam int N_FLAT = N_LANES * N_LINKS;
  localparam int PERIOD = `BRM_EVENT_PERIOD;
  localparam int EVT_LAST = `BRM_EVT_WINDOW - 1;
  localparam int D_IN = `BRM_D_IN;
  localparam int MAX_CYCLES = 1600;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [N_FLAT*64-1:0] s_tdata;
  logic [N_FLAT-1:0] s_tvalid;
  logic [N_FLAT-1:0] s_tlast;
  wire [N_FLAT-1:0] s_tready;
  wire [N_FLAT*64-1:0] m_tdata;
  wire [N_FLAT-1:0] m_tvalid;
  wire [N_FLAT-1:0] m_tlast;
  wire [N_SLOTS-1:0] m_evt_valid;
  wire [N_SLOTS*32-1:0] m_evt_id;
  wire [N_SLOTS*3-1:0] m_evt_offset;
  wire [N_SLOTS-1:0] m_sched_valid;
  wire [N_SLOTS*32-1:0] m_sched_id;
  wire [N_SLOTS*3-1:0] m_sched_offset;
  wire ev_tm_error;
  wire [6:0] ev_discard_cnt;

  brm_tm_distributor dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_link_tdata (s_tdata),
      .s_axis_link_tvalid(s_tvalid),
      .s_axis_link_tlast (s_tlast),
      .s_axis_link_tready(s_tready),
      .m_link_tdata      (m_tdata),
      .m_link_tvalid     (m_tvalid),
      .m_link_tlast      (m_tlast),
      .m_evt_valid       (m_evt_valid),
      .m_evt_id          (m_evt_id),
      .m_evt_offset      (m_evt_offset),
      .m_sched_valid     (m_sched_valid),
      .m_sched_id        (m_sched_id),
      .m_sched_offset    (m_sched_offset),
      .ev_tm_error       (ev_tm_error),
      .ev_discard_cnt    (ev_discard_cnt)
  );

  // Error pulse stage on its own, driven with bursts that the lanes cannot make
  logic [N_LANES-1:0] burst_events = '0;
  wire burst_pulse;

  brm_tm_pulses #(
      .N(N_LANES)
  ) u_pulses (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(burst_events),
      .m_pulse (burst_pulse)
  );

  // Stimulus by input cycle and flat link index
  logic [63:0] stim_data[MAX_CYCLES][N_FLAT];
  bit stim_valid[MAX_CYCLES][N_FLAT];
  bit stim_last[MAX_CYCLES][N_FLAT];
  bit reset_low[MAX_CYCLES];

  // Expected event starts
  typedef struct {
    int slot;
    int lane;
    int claim;
    int last;
    int id;
    int offset;
  } exp_event_t;
  exp_event_t expected[$];

  int lane_offset[N_LANES][N_OBJ];
  string case_name;
  int n_cases = 0;
  int n_events = 0;
  int n_words = 0;

  // Stimulus helpers
  function automatic void clear_case();
    for (int c = 0; c < MAX_CYCLES; c++) begin
      reset_low[c] = 1'b0;
      for (int i = 0; i < N_FLAT; i++) begin
        stim_data[c][i]  = 64'd0;
        stim_valid[c][i] = 1'b0;
        stim_last[c][i]  = 1'b0;
      end
    end
    expected.delete();
  endfunction

  function automatic void put(int c, int index, logic [63:0] data, bit last);
    if (c >= MAX_CYCLES) return;
    if (stim_valid[c][index])
      $fatal(1, "%s: testbench overlap at cycle %0d link %0d", case_name, c, index);
    stim_data[c][index]  = data;
    stim_valid[c][index] = 1'b1;
    stim_last[c][index]  = last;
  endfunction

  function automatic logic [63:0] header_word(int slot, int id);
    logic [63:0] word = 64'd0;
    word[`BRM_HDR_MARK] = `BRM_HDR_MARKER;
    word[`BRM_HDR_SLOT] = slot[2:0];
    word[`BRM_HDR_ID]   = id;
    return word;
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

  function automatic logic [63:0] object_word();
    logic [63:0] word = random_word();
    word[63:47] = 17'd0;
    return word;
  endfunction

  // Header, objects and trailer ending no later than last_cycle
  function automatic void add_packet(int lane, int link, int start, logic [63:0] header, int n_obj,
                                     int last_cycle);
    int c = start;
    int slack = last_cycle - (start + n_obj + 1);
    logic [63:0] trailer = random_word();
    trailer[`BRM_TRL_MARK] = `BRM_TRL_MARKER;
    put(c, lane * N_LINKS + link, header, 1'b0);
    c++;
    for (int i = 0; i < n_obj; i++) begin
      if (slack > 0 && $urandom_range(0, 3) == 0) begin
        c++;
        slack--;
      end
      put(c, lane * N_LINKS + link, object_word(), 1'b0);
      c++;
    end
    put(c, lane * N_LINKS + link, trailer, 1'b1);
  endfunction

  // A whole event of one lane. Returns the offset of the earliest header that
  // names the slot.
  function automatic int add_event(int lane, int slot, int grid, int id, int bad_slot_link = -1,
                                   int bad_slot = 0, int bad_id_link = -1, int bad_id = 0,
                                   int max_obj = 20);
    int first = 99;
    int n_obj;
    int last_offset = (max_obj < `BRM_MAX_OBJ) ? 15 : EVT_LAST;
    logic [63:0] vertex = 64'd0;
    for (int k = 0; k < N_OBJ; k++) begin
      int hdr_slot = (k == bad_slot_link) ? bad_slot : slot;
      int hdr_id = (k == bad_id_link) ? bad_id : id;
      n_obj = $urandom_range(0, (k >= 18) ? `BRM_MAX_MU_OBJ : `BRM_MAX_OBJ);
      if (n_obj > max_obj) n_obj = max_obj;
      add_packet(lane, k, grid + lane_offset[lane][k], header_word(hdr_slot, hdr_id), n_obj,
                 grid + last_offset);
      if (hdr_slot == slot && lane_offset[lane][k] < first) first = lane_offset[lane][k];
    end
    vertex[`BRM_VTX_ID] = id[7:0];
    put(grid + $urandom_range(first, last_offset), lane * N_LINKS + `BRM_VTX_LINK, vertex, 1'b1);
    return first;
  endfunction

  function automatic void expect_event(int slot, int lane, int grid, int offset, int id,
                                       int cut = MAX_CYCLES);
    exp_event_t e;
    e.slot = slot;
    e.lane = lane;
    e.claim = grid + offset;
    e.last = (grid + EVT_LAST < cut) ? grid + EVT_LAST : cut - 1;
    e.id = id;
    e.offset = offset;
    expected.push_back(e);
  endfunction

  // Per-link offsets 0..7 with the earliest link of every lane at 0
  function automatic void random_offsets(int min_offset[N_LANES]);
    for (int l = 0; l < N_LANES; l++) begin
      int zero_link = $urandom_range(0, N_OBJ - 1);
      for (int k = 0; k < N_OBJ; k++) begin
        lane_offset[l][k] = (k == zero_link) ? min_offset[l] : $urandom_range(min_offset[l], 7);
      end
    end
  endfunction

  // Expected state seen at the outputs
  function automatic bit reset_free(int first, int last);
    for (int c = first; c <= last; c++) begin
      if (c < 0 || c >= MAX_CYCLES || reset_low[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int steered_lane(int slot, int t);
    foreach (expected[i]) begin
      if (expected[i].slot == slot && expected[i].claim <= t && t <= expected[i].last) begin
        return expected[i].lane;
      end
    end
    return -1;
  endfunction

  function automatic bit lane_steered(int lane, int t);
    foreach (expected[i]) begin
      if (expected[i].lane == lane && expected[i].claim <= t && t <= expected[i].last) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Run one case and compare every cycle
  task automatic run_case(int n_cycles, int exp_tm_errors, int exp_discards = -1);
    int tm_errors = 0;
    int discards = 0;
    int model_discards = 0;
    int starts = 0;
    for (int c = 0; c < n_cycles + 8; c++) begin
      @(negedge clk);
      rst_n = (c < MAX_CYCLES) ? !reset_low[c] : 1'b1;
      for (int i = 0; i < N_FLAT; i++) begin
        s_tvalid[i] = (c < MAX_CYCLES) ? stim_valid[c][i] : 1'b0;
        s_tlast[i] = (c < MAX_CYCLES) ? stim_last[c][i] : 1'b0;
        s_tdata[i*64+:64] = (c < MAX_CYCLES) ? stim_data[c][i] : 64'd0;
      end
      #1;

      // Ready follows the reset
      if (s_tready !== {N_FLAT{rst_n}})
        $fatal(1, "%s: cycle %0d TREADY %0h with rst_n %0b", case_name, c, s_tready, rst_n);

      // Accepted words that no event holds
      if (c < MAX_CYCLES && reset_free(c, c + 4)) begin
        for (int l = 0; l < N_LANES; l++) begin
          if (!lane_steered(l, c)) begin
            for (int k = 0; k < N_LINKS; k++) model_discards += stim_valid[c][l*N_LINKS+k];
          end
        end
      end

      // Steered words and event starts, D_IN cycles after the input
      begin
        int t = c - D_IN;
        bit ok = (t >= 0) && reset_free(t, c - 1);
        for (int s = 0; s < N_SLOTS; s++) begin
          int lane = ok ? steered_lane(s, t) : -1;
          bit exp_start = 1'b0;
          int exp_id = 0;
          int exp_offset = 0;
          bit start_differs;
          bit schedule_differs;
          for (int k = 0; k < N_LINKS; k++) begin
            int input_link = lane * N_LINKS + k;
            int o = s * N_LINKS + k;
            bit exp_valid = (lane >= 0) && stim_valid[t][input_link];
            bit word_differs = exp_valid && (m_tdata[o*64+:64] !== stim_data[t][input_link] ||
                                             m_tlast[o] !== stim_last[t][input_link]);
            if (m_tvalid[o] !== exp_valid || word_differs) begin
              $fatal(
                  1,
                  "%s: cycle %0d instance %0d link %0d: input cycle %0d lane %0d, expected valid %0b data %h last %0b, got valid %0b data %h last %0b",
                  case_name, c, s, k, t, lane, exp_valid,
                  exp_valid ? stim_data[t][input_link] : 64'd0,
                  exp_valid ? stim_last[t][input_link] : 1'b0, m_tvalid[o], m_tdata[o*64+:64],
                  m_tlast[o]);
            end
            if (exp_valid) n_words++;
          end

          if (ok) begin
            foreach (expected[i]) begin
              if (expected[i].slot == s && expected[i].claim == t) begin
                exp_start = 1'b1;
                exp_id = expected[i].id;
                exp_offset = expected[i].offset;
              end
            end
          end

          start_differs = exp_start && (m_evt_id[s*32+:32] !== exp_id[31:0] ||
                                        m_evt_offset[s*3+:3] !== exp_offset[2:0]);
          if (m_evt_valid[s] !== exp_start || start_differs) begin
            $fatal(
                1,
                "%s: cycle %0d slot %0d: expected start %0b id %0d offset %0d, got start %0b id %0d offset %0d",
                case_name, c, s, exp_start, exp_id, exp_offset, m_evt_valid[s], m_evt_id[s*32+:32],
                m_evt_offset[s*3+:3]);
          end
          schedule_differs = m_evt_valid[s] && (m_sched_id[s*32+:32] !== m_evt_id[s*32+:32] ||
                                                m_sched_offset[s*3+:3] !== m_evt_offset[s*3+:3]);
          if (m_sched_valid[s] !== m_evt_valid[s] || schedule_differs) begin
            $fatal(1, "%s: cycle %0d slot %0d: schedule differs from event start", case_name, c, s);
          end
          starts += exp_start;
        end
      end

      tm_errors += ev_tm_error;
      discards += ev_discard_cnt;
    end

    if (starts != expected.size()) begin
      $fatal(1, "%s: %0d of %0d expected event starts seen", case_name, starts, expected.size());
    end
    if (tm_errors != exp_tm_errors) begin
      $fatal(1, "%s: expected %0d time-multiplex errors, got %0d", case_name, exp_tm_errors,
             tm_errors);
    end
    if (discards != model_discards || (exp_discards >= 0 && discards != exp_discards)) begin
      $fatal(1, "%s: expected %0d discarded words (case %0d), got %0d", case_name, model_discards,
             exp_discards, discards);
    end
    $display("%s: %0d starts, %0d tm errors, %0d discarded words", case_name, starts, tm_errors,
             discards);
    n_cases++;
    n_events += starts;
  endtask

  localparam int FIRST_GRID = 20;

  function automatic int grid_of(int slot, int n);
    return FIRST_GRID + 10 * slot + PERIOD * n;
  endfunction

  // Steady traffic with lane = slot, ids base + slot + 6n
  function automatic void steady(int n_events, int base, int skip_slot = -1, int skip_from = 99);
    for (int n = 0; n < n_events; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        if (s == skip_slot && n >= skip_from) continue;
        void'(add_event(s, s, grid_of(s, n), base + s + 6 * n));
        expect_event(s, s, grid_of(s, n), 0, base + s + 6 * n);
      end
    end
  endfunction

  function automatic void reset_cycles(int first, int last);
    for (int c = first; c <= last; c++) reset_low[c] = 1'b1;
  endfunction

  // Cases
  task automatic case_lock_steady();
    int min_offset[N_LANES] = '{0, 0, 0, 2, 0, 0};
    case_name = "lock and steady traffic";
    clear_case();
    reset_cycles(0, 4);
    random_offsets(min_offset);

    // Slot 3 starts one period late so that no slot locks on the skewed lane 3
    for (int n = 0; n < 20; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        int lane = (s + n) % N_LANES;
        int first;
        if (s == 3 && n == 0) continue;
        first = add_event(lane, s, grid_of(s, n), 7000 + s + 6 * n);
        expect_event(s, lane, grid_of(s, n), first, 7000 + s + 6 * n);
      end
    end
    run_case(grid_of(5, 20) + 40, 0, 0);
  endtask

  task automatic case_reset_in_window();
    int min_offset[N_LANES] = '{0, 0, 0, 0, 0, 0};
    int release_cycle = grid_of(0, 4) + 3;
    case_name = "reset released inside a window";
    clear_case();
    random_offsets(min_offset);
    for (int l = 0; l < N_LANES; l++) begin
      for (int k = 0; k < N_OBJ; k++) lane_offset[l][k] = (k < 10) ? 0 : 5;
    end
    reset_cycles(0, 4);
    reset_cycles(grid_of(3, 3) + 12, release_cycle - 1);
    for (int n = 0; n < 12; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        int g = grid_of(s, n);
        int id = 300 + s + 6 * n;
        void'(add_event(s, s, g, id));
        // Before the reset, events are cut by it. After it, slots 0 and 1 see
        // their first headers less than 8 cycles after the release.
        if (g + 2 < grid_of(3, 3) + 12) begin
          expect_event(s, s, g, 0, id, grid_of(3, 3) + 12);
        end else if (g >= release_cycle && !(n == 4 && s == 1)) begin
          expect_event(s, s, g, 0, id);
        end
      end
    end
    run_case(grid_of(5, 12) + 40, 2);
  endtask

  task automatic case_corrupt_id();
    int min_offset[N_LANES] = '{0, 0, 0, 0, 0, 0};
    case_name = "one corrupt header id";
    clear_case();
    random_offsets(min_offset);
    lane_offset[0][0] = 0;
    reset_cycles(0, 4);
    for (int n = 0; n < 7; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        int id = 82 + s + 6 * n;
        if (s == 0 && n == 3) void'(add_event(s, s, grid_of(s, n), id, -1, 0, 0, 612));
        else void'(add_event(s, s, grid_of(s, n), id));
        expect_event(s, s, grid_of(s, n), 0, id);
      end
    end
    run_case(grid_of(5, 7) + 40, 0, 0);
  endtask

  task automatic case_id_jump();
    int min_offset[N_LANES] = '{0, 0, 0, 0, 0, 0};
    int header_id[8] = '{82, 88, 94, 100, 500, 506, 512, 518};
    int start_id[8] = '{82, 88, 94, 100, 106, 112, 512, 518};
    case_name = "genuine id jump";
    clear_case();
    random_offsets(min_offset);
    reset_cycles(0, 4);
    for (int n = 0; n < 8; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        int id = (s == 0) ? header_id[n] : 82 + s + 6 * n;
        void'(add_event(s, s, grid_of(s, n), id));
        expect_event(s, s, grid_of(s, n), 0, (s == 0) ? start_id[n] : id);
      end
    end
    run_case(grid_of(5, 8) + 40, 0, 0);
  endtask

  task automatic case_wrong_slot_header();
    int min_offset[N_LANES] = '{0, 0, 0, 0, 0, 0};
    int first;
    case_name = "earliest header names the wrong slot";
    clear_case();
    random_offsets(min_offset);
    lane_offset[2][0] = 0;
    for (int k = 1; k < N_OBJ; k++) lane_offset[2][k] = $urandom_range(1, 7);
    reset_cycles(0, 4);
    for (int n = 0; n < 6; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        int id = 40 + s + 6 * n;
        if (s == 2 && n == 2) begin
          first = add_event(s, s, grid_of(s, n), id, 0, 4);
          expect_event(s, s, grid_of(s, n), first, id);
        end else begin
          first = add_event(s, s, grid_of(s, n), id);
          expect_event(s, s, grid_of(s, n), 0, id);
        end
      end
    end
    run_case(grid_of(5, 6) + 40, 1);
  endtask

  task automatic case_shared_slot();
    int min_offset[N_LANES] = '{0, 0, 0, 0, 0, 0};
    case_name = "two lanes name one slot";
    clear_case();
    random_offsets(min_offset);
    lane_offset[3] = lane_offset[1];
    reset_cycles(0, 4);
    for (int n = 0; n < 6; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        int id = 500 + s + 6 * n;
        void'(add_event(s, s, grid_of(s, n), id));
        expect_event(s, s, grid_of(s, n), 0, id);
      end
    end

    // Lane 3 repeats slot 1 in the same cycles as lane 1, with short packets
    void'(add_event(3, 1, grid_of(1, 2), 500 + 1 + 12, -1, 0, -1, 0, 4));
    run_case(grid_of(5, 6) + 40, 1);
  endtask

  task automatic case_stray_words();
    int min_offset[N_LANES] = '{0, 0, 0, 0, 0, 0};
    logic [63:0] word;
    case_name = "words outside every window";
    clear_case();
    random_offsets(min_offset);
    reset_cycles(0, 4);
    for (int n = 0; n < 5; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        int id = 900 + s + 6 * n;
        void'(add_event(s, s, grid_of(s, n), id, -1, 0, -1, 0, (s == 3 && n == 2) ? 4 : 20));
        expect_event(s, s, grid_of(s, n), 0, id);
      end
    end

    // Packet without header on idle lane 2
    put(grid_of(1, 2) + 0, 2 * N_LINKS + 5, object_word(), 1'b0);
    put(grid_of(1, 2) + 1, 2 * N_LINKS + 5, object_word(), 1'b0);
    put(grid_of(1, 2) + 2, 2 * N_LINKS + 5, object_word(), 1'b1);

    // Late beats after the window of lane 3
    put(grid_of(3, 2) + 34, 3 * N_LINKS + 7, object_word(), 1'b0);
    put(grid_of(3, 2) + 35, 3 * N_LINKS + 7, object_word(), 1'b1);

    // Vertex word on idle lane 4
    word = 64'd0;
    put(grid_of(1, 3) + 3, 4 * N_LINKS + `BRM_VTX_LINK, word, 1'b1);
    run_case(grid_of(5, 5) + 40, 0, 6);
  endtask

  task automatic case_relock();
    int min_offset[N_LANES] = '{0, 0, 0, 0, 0, 0};
    case_name = "slot 5 moves its grid and relocks";
    clear_case();
    random_offsets(min_offset);
    reset_cycles(0, 4);
    steady(10, 2000, 5, 0);
    for (int n = 0; n < 3; n++) begin
      void'(add_event(5, 5, grid_of(5, n), 2005 + 6 * n));
      expect_event(5, 5, grid_of(5, n), 0, 2005 + 6 * n);
    end

    // Three events off the grid are lost, then the slot relocks
    for (int n = 3; n < 10; n++) begin
      void'(add_event(5, 5, grid_of(5, n) + 20, 2005 + 6 * n));
      if (n >= 6) expect_event(5, 5, grid_of(5, n) + 20, 0, 2005 + 6 * n);
    end
    run_case(grid_of(5, 10) + 60, 3);
  endtask

  // One pulse a cycle for every event, with up to 16 waiting at once. The
  // bursts of 6, 6 and 5 events leave exactly 15 waiting in the third cycle.
  task automatic case_pulses();
    int sizes[$] = '{6, 6, 5, 0, 0, 1, 6, 0, 2};
    int waiting = 0;
    int events = 0;
    int pulses = 0;
    case_name = "pulses from bursts of events";
    for (int n = 0; n < 200; n++) begin
      int size = 0;
      if (n < sizes.size()) size = sizes[n];
      else if (n < 150) size = $urandom_range(0, N_LANES);
      if (waiting + size > 16) size = 16 - waiting;

      @(negedge clk);
      if (burst_pulse !== (waiting > 0))
        $fatal(1, "%s: cycle %0d with %0d waiting, pulse %0b", case_name, n, waiting, burst_pulse);
      if (waiting > 0) waiting--;
      pulses += burst_pulse;

      burst_events = '0;
      for (int i = 0; i < size; i++) burst_events[i] = 1'b1;
      burst_events = burst_events << $urandom_range(0, N_LANES - size);
      waiting += size;
      events += size;
    end
    if (waiting != 0 || pulses != events)
      $fatal(1, "%s: %0d events, %0d pulses, %0d waiting", case_name, events, pulses, waiting);
    $display("%s: %0d events, %0d pulses", case_name, events, pulses);
    n_cases++;
  endtask

  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    void'($urandom(32'h7D15_0001));
    s_tvalid = '0;
    s_tlast  = '0;
    s_tdata  = '0;
    case_lock_steady();
    case_reset_in_window();
    case_corrupt_id();
    case_id_jump();
    case_wrong_slot_header();
    case_shared_slot();
    case_stray_words();
    case_relock();
    case_pulses();
    $display("TEST PASSED tm_distributor: %0d cases, %0d event starts, %0d steered words", n_cases,
             n_events, n_words);
    $finish;
  end

endmodule
`default_nettype wire
