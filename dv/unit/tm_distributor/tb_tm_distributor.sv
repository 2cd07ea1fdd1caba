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
  localparam int HDR_LAST = `BRM_HDR_WINDOW - 1;
  localparam int MAX_CYCLES = 2000;
  localparam int WATCHDOG = 200000;

  // Pulse delays at the distributor ports, one cycle before the chip counters
  localparam int TM_DELAY = 3;
  localparam int DISCARD_DELAY = 5;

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
  wire [N_SLOTS*3-1:0] m_evt_advance;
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
      .m_evt_advance     (m_evt_advance),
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
    int advance;
  } exp_event_t;
  exp_event_t expected[$];

  // Events of steady traffic, turned into expected starts by the slot model.
  // links_at[o] holds the links whose header names the slot at offset o.
  typedef struct {
    int slot;
    int lane;
    int grid;
    int id;
    logic [7:0][N_OBJ-1:0] links_at;
  } planned_t;
  planned_t planned[$];

  // Header cycles of expected time-multiplex errors, when a case gives them
  int tm_headers[$];

  // Header offset of each link, the same on every lane
  int link_offset[N_OBJ];
  string case_name;
  int n_cases = 0;
  int n_events = 0;
  int n_words = 0;
  int case_errors = 0;
  string failed_cases[$];

  // Failed checks are counted per case, and the run fails after the last case
  function automatic void fail(string message);
    case_errors++;
    if (case_errors <= 4) $display("ERROR %s: %s", case_name, message);
  endfunction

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
    planned.delete();
    tm_headers.delete();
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

  // Object word whose reserved bits begin with the header marker
  function automatic logic [63:0] marked_object(int slot, int id);
    logic [63:0] word = object_word();
    word[`BRM_HDR_MARK] = `BRM_HDR_MARKER;
    word[`BRM_HDR_SLOT] = slot[2:0];
    word[`BRM_HDR_ID]   = id;
    return word;
  endfunction

  function automatic void clear_link(int lane, int link, int first, int last);
    for (int c = first; c <= last && c < MAX_CYCLES; c++) begin
      stim_data[c][lane*N_LINKS+link]  = 64'd0;
      stim_valid[c][lane*N_LINKS+link] = 1'b0;
      stim_last[c][lane*N_LINKS+link]  = 1'b0;
    end
  endfunction

  function automatic int trailer_cycle(int lane, int link, int first);
    for (int c = first; c < MAX_CYCLES; c++) begin
      if (stim_valid[c][lane*N_LINKS+link] && stim_last[c][lane*N_LINKS+link]) return c;
    end
    $fatal(1, "%s: no trailer on lane %0d link %0d from cycle %0d", case_name, lane, link, first);
    return -1;
  endfunction

  // Header and one object a cycle up to last_object, with no trailer
  function automatic void add_open_packet(int lane, int link, int start, logic [63:0] header,
                                          int last_object);
    put(start, lane * N_LINKS + link, header, 1'b0);
    for (int c = start + 1; c <= last_object; c++) begin
      put(c, lane * N_LINKS + link, object_word(), 1'b0);
    end
  endfunction

  // Header, the given objects and a trailer, one beat a cycle
  function automatic void add_short_packet(int lane, int link, int start, logic [63:0] header,
                                           logic [63:0] objects[$]);
    logic [63:0] trailer = random_word();
    trailer[`BRM_TRL_MARK] = `BRM_TRL_MARKER;
    put(start, lane * N_LINKS + link, header, 1'b0);
    foreach (objects[i]) put(start + 1 + i, lane * N_LINKS + link, objects[i], 1'b0);
    put(start + 1 + objects.size(), lane * N_LINKS + link, trailer, 1'b1);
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
                                   int max_obj = 20, int vertex_offset = -1);
    int first = 99;
    int n_obj;
    int last_offset = (max_obj < `BRM_MAX_OBJ) ? 15 : EVT_LAST;
    logic [63:0] vertex = 64'd0;
    for (int k = 0; k < N_OBJ; k++) begin
      int hdr_slot = (k == bad_slot_link) ? bad_slot : slot;
      int hdr_id = (k == bad_id_link) ? bad_id : id;
      n_obj = $urandom_range(0, (k >= 18) ? `BRM_MAX_MU_OBJ : `BRM_MAX_OBJ);
      if (n_obj > max_obj) n_obj = max_obj;
      add_packet(lane, k, grid + link_offset[k], header_word(hdr_slot, hdr_id), n_obj,
                 grid + last_offset);
      if (hdr_slot == slot && link_offset[k] < first) first = link_offset[k];
    end
    vertex[`BRM_VTX_ID] = id[7:0];
    if (vertex_offset < 0) vertex_offset = $urandom_range(first, last_offset);
    put(grid + vertex_offset, lane * N_LINKS + `BRM_VTX_LINK, vertex, 1'b1);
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
    e.advance = 0;
    expected.push_back(e);
  endfunction

  // A lock before the window starts its event at the header with the advance
  function automatic void expect_early(int slot, int lane, int header, int id, int advance);
    expect_event(slot, lane, header, 0, id);
    expected[$].advance = advance;
  endfunction

  function automatic void early_on_grid(int lane, int slot, int header, int id, int advance);
    void'(add_event(lane, slot, header, id));
    expect_early(slot, lane, header, id, advance);
  endfunction

  // Link offsets 0..7 drawn once for all lanes, one random link at 0
  function automatic void random_offsets();
    int zero_link = $urandom_range(0, N_OBJ - 1);
    for (int k = 0; k < N_OBJ; k++) link_offset[k] = (k == zero_link) ? 0 : $urandom_range(0, 7);
  endfunction

  // One link at offset 0, the next at 1 and the rest at 1 to 4
  function automatic void early_link(int link);
    for (int k = 0; k < N_OBJ; k++) link_offset[k] = $urandom_range(1, 4);
    link_offset[link] = 0;
    link_offset[(link+1)%N_OBJ] = 1;
  endfunction

  // One link at offset 0 and link k at 1 + k mod 4
  function automatic void spaced_offsets(int link);
    for (int k = 0; k < N_OBJ; k++) link_offset[k] = 1 + k % 4;
    link_offset[link] = 0;
  endfunction

  function automatic void lose_packet(int lane, int link, int grid);
    clear_link(lane, link, grid, grid + EVT_LAST);
  endfunction

  // Drops every packet whose header comes before offset cut, and tells
  // whether a header is left
  function automatic bit lose_below(int lane, int grid, int cut);
    bit kept = 1'b0;
    for (int k = 0; k < N_OBJ; k++) begin
      if (link_offset[k] < cut) lose_packet(lane, k, grid);
      else kept = 1'b1;
    end
    return kept;
  endfunction

  // The header keeps its place but carries marker 0xA4
  function automatic void spoil_header(int lane, int link, int grid);
    stim_data[grid+link_offset[link]][lane*N_LINKS+link][`BRM_HDR_MARK] = 8'hA4;
  endfunction

  function automatic void event_with_vertex(int lane, int slot, int grid, int id, int vertex);
    void'(add_event(lane, slot, grid, id, -1, 0, -1, 0, 20, vertex));
  endfunction

  function automatic void expect_tm(int header_cycle);
    tm_headers.push_back(header_cycle);
  endfunction

  // Planned events take their headers from the finished stimulus
  function automatic void plan_event(int lane, int slot, int grid, int id);
    planned_t p;
    p.slot = slot;
    p.lane = lane;
    p.grid = grid;
    p.id = id;
    p.links_at = '0;
    for (int o = 0; o <= HDR_LAST; o++) begin
      for (int k = 0; k < N_OBJ; k++) begin
        logic [63:0] word = stim_data[grid+o][lane*N_LINKS+k];
        if (stim_valid[grid+o][lane*N_LINKS+k] && word[`BRM_HDR_MARK] == `BRM_HDR_MARKER &&
            word[`BRM_HDR_SLOT] == slot[2:0])
          p.links_at[o][k] = 1'b1;
      end
    end
    planned.push_back(p);
  endfunction

  // Slot model for traffic without strays, with right ids, and with lanes
  // that never carry two events within a period. Every slot locks on its
  // first event and never unlocks.
  function automatic void model_plan();
    bit locked[N_SLOTS];
    bit fresh[N_SLOTS];
    bit suspect[N_SLOTS];
    int grid[N_SLOTS];
    int grid_id[N_SLOTS];
    logic [N_OBJ-1:0] record[N_SLOTS];
    int count[N_SLOTS][N_OBJ];
    int last_counted[N_LANES];
    foreach (locked[s]) begin
      locked[s]  = 1'b0;
      fresh[s]   = 1'b0;
      suspect[s] = 1'b0;
      record[s]  = '0;
    end
    foreach (last_counted[l]) last_counted[l] = -100;
    planned.sort() with (item.grid);

    foreach (planned[i]) begin
      int s = planned[i].slot;
      int lane = planned[i].lane;
      int start = -1;
      int event_point = 0;
      bit lock = 1'b0;
      for (int o = 0; o <= HDR_LAST; o++) begin
        int header = planned[i].grid + o;
        logic [N_OBJ-1:0] links = planned[i].links_at[o];
        int point;
        int point_id;
        int delta;
        bit mismatch = 1'b0;
        if (links == '0) continue;

        // Headers of the started event enter the record, and a known link at
        // another count inside the event window raises suspicion
        if (start >= 0) begin
          int at = header - event_point;
          bit in_window = at >= 0 && at <= HDR_LAST;
          for (int k = 0; k < N_OBJ; k++) begin
            if (!links[k]) continue;
            if (!record[s][k]) begin
              record[s][k] = 1'b1;
              count[s][k]  = in_window ? at : -1;
            end else if (at >= 0 && at <= EVT_LAST && count[s][k] >= 0 && count[s][k] != at) begin
              suspect[s] = 1'b1;
            end
          end
          continue;
        end

        // Lock
        if (!locked[s]) begin
          expect_event(s, lane, header, 0, planned[i].id);
          locked[s] = 1'b1;
          lock = 1'b1;
          grid[s] = header;
          grid_id[s] = planned[i].id;
          start = o;
          event_point = header;
          record[s] = links;
          suspect[s] = 1'b0;
          for (int k = 0; k < N_OBJ; k++) count[s][k] = 0;
          continue;
        end

        // Nearest grid point of the running grid
        point = grid[s] + PERIOD * ((header - grid[s] + HDR_LAST) / PERIOD);
        point_id = grid_id[s] + 6 * ((point - grid[s]) / PERIOD);
        delta = header - point;
        if (delta < -HDR_LAST || delta > HDR_LAST || point == grid[s])
          $fatal(1, "%s: planned header of slot %0d at %0d is off its grid", case_name, s, header);
        if (planned[i].id != point_id)
          $fatal(1, "%s: planned id %0d of slot %0d, expected %0d", case_name, planned[i].id, s,
                 point_id);
        for (int k = 0; k < N_OBJ; k++) begin
          if (links[k] && record[s][k] && count[s][k] >= 0 && count[s][k] != delta) mismatch = 1'b1;
        end

        // Before the window only a link missing from the record locks. A late
        // claim locks again on a fresh slot or when the record does not fit.
        if (delta < 0) begin
          if ((links & ~record[s]) != '0) begin
            expect_early(s, lane, header, point_id, -delta);
            lock  = 1'b1;
            start = o;
          end else if (header > last_counted[lane] + HDR_LAST) begin
            expect_tm(header);
            last_counted[lane] = header;
          end
        end else if (delta > 0 && (fresh[s] || mismatch || suspect[s])) begin
          expect_event(s, lane, header, 0, point_id);
          lock  = 1'b1;
          start = o;
        end else begin
          expect_event(s, lane, point, delta, point_id);
          grid[s] = point;
          event_point = point;
          start = o;
          // An on-time claim clears the suspicion whatever its own cycle
          // shows, and a late claim that keeps the grid has no mismatch
          if (delta == 0) suspect[s] = 1'b0;
          for (int k = 0; k < N_OBJ; k++) begin
            if (links[k] && !record[s][k]) begin
              record[s][k] = 1'b1;
              count[s][k]  = delta;
            end
          end
        end
        if (lock) begin
          grid[s] = header;
          event_point = header;
          record[s] = links;
          suspect[s] = 1'b0;
          for (int k = 0; k < N_OBJ; k++) count[s][k] = 0;
        end
        if (start >= 0) grid_id[s] = point_id;
      end

      if (start < 0)
        $fatal(1, "%s: planned event of slot %0d at %0d never starts", case_name, s,
               planned[i].grid);

      // A lock stays fresh while its event shows one link, and a claim ends it
      fresh[s] = lock && $countones(record[s]) == 1;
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
    int discard_due[MAX_CYCLES+DISCARD_DELAY];
    bit tm_due[MAX_CYCLES+64];
    bit tm_exact = tm_headers.size() > 0;
    string message;

    // Pulse cycles, one a cycle when headers meet
    case_errors = 0;
    foreach (discard_due[c]) discard_due[c] = 0;
    foreach (tm_due[c]) tm_due[c] = 1'b0;
    tm_headers.sort();
    begin
      int next_pulse = 0;
      foreach (tm_headers[i]) begin
        int pulse = tm_headers[i] + TM_DELAY;
        if (pulse < next_pulse) pulse = next_pulse;
        tm_due[pulse] = 1'b1;
        next_pulse = pulse + 1;
      end
    end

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
        fail($sformatf("cycle %0d TREADY %0h with rst_n %0b", c, s_tready, rst_n));

      // Accepted words that no event holds
      if (c < MAX_CYCLES && reset_free(c, c + 4)) begin
        for (int l = 0; l < N_LANES; l++) begin
          if (!lane_steered(l, c)) begin
            for (int k = 0; k < N_LINKS; k++) begin
              model_discards += stim_valid[c][l*N_LINKS+k];
              discard_due[c+DISCARD_DELAY] += stim_valid[c][l*N_LINKS+k];
            end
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
          int exp_advance = 0;
          bit start_differs;
          bit schedule_differs;
          for (int k = 0; k < N_LINKS; k++) begin
            int input_link = lane * N_LINKS + k;
            int o = s * N_LINKS + k;
            bit exp_valid = (lane >= 0) && stim_valid[t][input_link];
            bit word_differs = exp_valid && (m_tdata[o*64+:64] !== stim_data[t][input_link] ||
                                             m_tlast[o] !== stim_last[t][input_link]);
            if (m_tvalid[o] !== exp_valid || word_differs) begin
              $sformat(
                  message,
                  "cycle %0d instance %0d link %0d: input cycle %0d lane %0d, expected valid %0b data %h last %0b, got valid %0b data %h last %0b",
                  c, s, k, t, lane, exp_valid, exp_valid ? stim_data[t][input_link] : 64'd0,
                  exp_valid ? stim_last[t][input_link] : 1'b0, m_tvalid[o], m_tdata[o*64+:64],
                  m_tlast[o]);
              fail(message);
            end
            if (exp_valid) n_words++;
          end

          if (ok) begin
            foreach (expected[i]) begin
              if (expected[i].slot == s && expected[i].claim == t) begin
                exp_start = 1'b1;
                exp_id = expected[i].id;
                exp_offset = expected[i].offset;
                exp_advance = expected[i].advance;
              end
            end
          end

          start_differs = exp_start && (m_evt_id[s*32+:32] !== exp_id[31:0] ||
                                        m_evt_offset[s*3+:3] !== exp_offset[2:0] ||
                                        m_evt_advance[s*3+:3] !== exp_advance[2:0]);
          if (m_evt_valid[s] !== exp_start || start_differs) begin
            $sformat(
                message,
                "cycle %0d slot %0d: expected start %0b id %0d offset %0d advance %0d, got start %0b id %0d offset %0d advance %0d",
                c, s, exp_start, exp_id, exp_offset, exp_advance, m_evt_valid[s],
                m_evt_id[s*32+:32], m_evt_offset[s*3+:3], m_evt_advance[s*3+:3]);
            fail(message);
          end
          schedule_differs = m_evt_valid[s] && (m_sched_id[s*32+:32] !== m_evt_id[s*32+:32] ||
                                                m_sched_offset[s*3+:3] !== m_evt_offset[s*3+:3]);
          if (m_sched_valid[s] !== m_evt_valid[s] || schedule_differs) begin
            fail($sformatf("cycle %0d slot %0d: schedule differs from event start", c, s));
          end
          starts += exp_start;
        end
      end

      // Error pulses and discard counts by cycle
      if (tm_exact && ev_tm_error !== tm_due[c]) begin
        $sformat(message, "cycle %0d: expected tm error pulse %0b, got %0b", c, tm_due[c],
                 ev_tm_error);
        fail(message);
      end
      if (c < MAX_CYCLES && ev_discard_cnt !== 7'(discard_due[c])) begin
        $sformat(message, "cycle %0d: expected %0d discarded words, got %0d", c, discard_due[c],
                 ev_discard_cnt);
        fail(message);
      end
      tm_errors += ev_tm_error;
      discards += ev_discard_cnt;
    end

    if (tm_exact && exp_tm_errors != tm_headers.size()) begin
      $fatal(1, "%s: testbench gives %0d tm errors and %0d header cycles", case_name,
             exp_tm_errors, tm_headers.size());
    end
    if (starts != expected.size()) begin
      fail($sformatf("%0d of %0d expected event starts seen", starts, expected.size()));
    end
    if (tm_errors != exp_tm_errors) begin
      fail($sformatf("expected %0d time-multiplex errors, got %0d", exp_tm_errors, tm_errors));
    end
    if (discards != model_discards || (exp_discards >= 0 && discards != exp_discards)) begin
      $sformat(message, "expected %0d discarded words (case %0d), got %0d", model_discards,
               exp_discards, discards);
      fail(message);
    end
    if (case_errors > 0) begin
      $display("FAILED %s: %0d errors", case_name, case_errors);
      failed_cases.push_back(case_name);
    end else begin
      $display("%s: %0d starts, %0d tm errors, %0d discarded words", case_name, starts, tm_errors,
               discards);
    end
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
    case_name = "lock and steady traffic";
    clear_case();
    reset_cycles(0, 4);
    random_offsets();

    // Events on lane 3 lose the packets of the links below offset 2, and slot
    // 3 starts one period late so that no slot locks there. Every slot locks
    // on a whole event, so each visit to lane 3 is claimed 2 cycles late on
    // the kept grid, and the next lane is on time.
    for (int n = 0; n < 20; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        int lane = (s + n) % N_LANES;
        if (s == 3 && n == 0) continue;
        void'(add_event(lane, s, grid_of(s, n), 7000 + s + 6 * n));
        if (lane == 3 && !lose_below(lane, grid_of(s, n), 2))
          $fatal(1, "%s: no link at offset 2 or more", case_name);
        plan_event(lane, s, grid_of(s, n), 7000 + s + 6 * n);
      end
    end
    model_plan();
    run_case(grid_of(5, 20) + 40, tm_headers.size());
  endtask

  task automatic case_reset_in_window();
    int release_cycle = grid_of(0, 4) + 3;
    case_name = "reset released inside a window";
    clear_case();
    for (int k = 0; k < N_OBJ; k++) link_offset[k] = (k < 10) ? 0 : 5;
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
    case_name = "one corrupt header id";
    clear_case();
    random_offsets();
    link_offset[0] = 0;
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
    int header_id[8] = '{82, 88, 94, 100, 500, 506, 512, 518};
    int start_id[8] = '{82, 88, 94, 100, 106, 112, 512, 518};
    case_name = "genuine id jump";
    clear_case();
    random_offsets();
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
    int first;
    case_name = "earliest header names the wrong slot";
    clear_case();
    link_offset[0] = 0;
    for (int k = 1; k < N_OBJ; k++) link_offset[k] = $urandom_range(1, 7);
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
    case_name = "two lanes name one slot";
    clear_case();
    random_offsets();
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
    logic [63:0] word;
    case_name = "words outside every window";
    clear_case();
    random_offsets();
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
    case_name = "slot 5 moves its grid and relocks";
    clear_case();
    random_offsets();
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

  // An event on its grid, started at its earliest header
  function automatic void event_on_grid(int lane, int slot, int grid, int id, int max_obj = 20);
    int first = add_event(lane, slot, grid, id, -1, 0, -1, 0, max_obj);
    expect_event(slot, lane, grid, first, id);
  endfunction

  task automatic case_open_packet();
    int trailer;
    case_name = "packet without TLAST";
    clear_case();
    early_link(3);
    reset_cycles(0, 4);

    // Slots 1 and 2 share lane 0, and link 3 of slot 1 sends no trailer
    event_on_grid(1, 1, 30, 100);
    event_on_grid(0, 1, 90, 106);
    trailer = trailer_cycle(0, 3, 90);
    clear_link(0, 3, trailer, trailer);
    event_on_grid(1, 1, 150, 112);
    event_on_grid(0, 1, 210, 118);
    event_on_grid(2, 2, 70, 200);
    event_on_grid(0, 2, 130, 206);
    event_on_grid(2, 2, 190, 212);
    event_on_grid(0, 2, 250, 218);

    // Slots 4 and 5 share lane 4, and the trailer of link 3 has TLAST low
    event_on_grid(3, 4, 45, 400);
    event_on_grid(4, 4, 105, 406);
    trailer = trailer_cycle(4, 3, 105);
    stim_last[trailer][4*N_LINKS+3] = 1'b0;
    event_on_grid(3, 4, 165, 412);
    event_on_grid(4, 4, 225, 418);
    event_on_grid(5, 5, 85, 500);
    event_on_grid(4, 5, 145, 506);
    event_on_grid(5, 5, 205, 512);
    event_on_grid(4, 5, 265, 518);
    run_case(340, 0);
  endtask

  task automatic case_frame_cut();
    case_name = "packet cut by its frame";
    clear_case();
    early_link(9);
    reset_cycles(0, 4);

    // Slot 0 at 90 and slot 3 at 122 back to back on lane 2. Link 9 of slot 0
    // has no trailer and a word with the marker at frame cycle 31.
    event_on_grid(0, 0, 30, 10);
    event_on_grid(2, 0, 90, 16);
    clear_link(2, 9, 90, 121);
    add_open_packet(2, 9, 90, header_word(0, 16), 95);
    put(121, 2 * N_LINKS + 9, marked_object(3, 309), 1'b0);
    event_on_grid(0, 0, 150, 22);
    event_on_grid(2, 0, 210, 28);
    event_on_grid(3, 3, 62, 303);
    event_on_grid(2, 3, 122, 309);
    event_on_grid(3, 3, 182, 315);
    event_on_grid(2, 3, 242, 321);

    // Slot 4 at 110 and slot 5 at 142 on lane 5, muon link 19 cut the same way
    event_on_grid(4, 4, 50, 40);
    event_on_grid(5, 4, 110, 46);
    clear_link(5, 19, 110, 141);
    add_open_packet(5, 19, 110 + link_offset[19], header_word(4, 46), 113 + link_offset[19]);
    put(141, 5 * N_LINKS + 19, marked_object(4, 46), 1'b0);
    event_on_grid(4, 4, 170, 52);
    event_on_grid(1, 5, 82, 55);
    event_on_grid(5, 5, 142, 61);
    event_on_grid(1, 5, 202, 67);
    run_case(300, 0);
  endtask

  task automatic case_stray_beats();
    int trailer;
    case_name = "beat after a trailer and lone words";
    clear_case();
    early_link(0);
    reset_cycles(0, 4);

    // One more beat after the trailers of links 0 and 11 of slot 2 on lane 1,
    // then slot 3 on lane 1 forty cycles later
    event_on_grid(1, 2, 40, 20);
    trailer = trailer_cycle(1, 0, 40);
    put(trailer + 1, 1 * N_LINKS + 0, object_word(), 1'b0);
    trailer = trailer_cycle(1, 11, 40);
    put(trailer + 1, 1 * N_LINKS + 11, object_word(), 1'b0);
    event_on_grid(2, 2, 100, 26);
    event_on_grid(1, 2, 160, 32);
    event_on_grid(2, 2, 220, 38);
    event_on_grid(3, 3, 20, 30);
    event_on_grid(1, 3, 80, 36);
    event_on_grid(0, 3, 140, 42);
    event_on_grid(1, 3, 200, 48);

    // Lone word on idle lane 3 before slot 4, which is locked
    event_on_grid(4, 4, 50, 70);
    put(90, 3 * N_LINKS + 0, object_word(), 1'b0);
    event_on_grid(3, 4, 110, 76);
    event_on_grid(4, 4, 170, 82);
    event_on_grid(3, 4, 230, 88);

    // Lone word on idle lane 5 before the first event of slot 5
    put(60, 5 * N_LINKS + 0, object_word(), 1'b0);
    for (int n = 0; n < 4; n++) event_on_grid(5, 5, 80 + PERIOD * n, 90 + 6 * n);
    run_case(300, 0);
  endtask

  task automatic case_marked_objects();
    int header_offset;
    int marked_cycle;
    logic [63:0] objects[$];
    case_name = "objects with the marker inside packets";
    clear_case();
    random_offsets();
    reset_cycles(0, 4);

    // Link 2 of slot 0 carries words with the marker that name slot 0 and the
    // unlocked slot 1. Slot 1 then locks at its first header 3 cycles later.
    for (int n = 0; n < 3; n++) event_on_grid(0, 0, 30 + PERIOD * n, 600 + 6 * n);
    header_offset = link_offset[2];
    clear_link(0, 2, 90, 90 + EVT_LAST);
    objects = '{object_word(), marked_object(0, 999), marked_object(1, 700)};
    add_short_packet(0, 2, 90 + header_offset, header_word(0, 606), objects);
    marked_cycle = 90 + header_offset + 3;
    for (int n = 0; n < 3; n++) event_on_grid(1, 1, marked_cycle + 3 + PERIOD * n, 701 + 6 * n);

    // A stray packet of slot 3 on idle lane 4 carries words with the marker 5
    // and 9 cycles after its header. The discarded header opens no packet, so
    // both words are headers as well, and the one 9 cycles after the first
    // counts again. So does a header 20 cycles after the first.
    for (int n = 0; n < 4; n++) event_on_grid(3, 3, 50 + PERIOD * n, 803 + 6 * n);
    objects.delete();
    for (int i = 0; i < 10; i++) objects.push_back(object_word());
    objects[4] = marked_object(3, 815);
    objects[8] = marked_object(3, 815);
    add_short_packet(4, 10, 125, header_word(3, 815), objects);
    expect_tm(125);
    expect_tm(134);
    objects = '{object_word()};
    add_short_packet(4, 10, 145, header_word(3, 815), objects);
    expect_tm(145);
    run_case(300, 3);
  endtask

  task automatic case_reset_cut();
    logic [63:0] objects[$];
    case_name = "rst_n cuts packets";
    clear_case();
    early_link(3);
    reset_cycles(0, 4);
    reset_cycles(106, 108);

    // Slot 2 on lane 2 and slot 4 on lane 4, cut by rst_n in cycles 106 to 108
    event_on_grid(2, 2, 40, 196);
    void'(add_event(2, 2, 100, 202));
    expect_event(2, 2, 100, 0, 202, 106);
    event_on_grid(4, 4, 35, 398);
    void'(add_event(4, 4, 95, 404));
    expect_event(4, 4, 95, 0, 404, 106);

    // The earliest links keep sending objects after the release, without a
    // trailer. Links 7 and 0 send a header in the first cycle after it, which
    // is a time-multiplex error because the slots have just unlocked.
    clear_link(2, 3, 100, 131);
    add_open_packet(2, 3, 100, header_word(2, 202), 115);
    clear_link(2, 7, 100, 131);
    add_open_packet(2, 7, 100 + link_offset[7], header_word(2, 202), 105);
    objects = '{object_word(), object_word()};
    add_short_packet(2, 7, 109, header_word(2, 208), objects);
    expect_tm(109);
    clear_link(4, 3, 95, 126);
    add_open_packet(4, 3, 95, header_word(4, 404), 114);
    clear_link(4, 0, 95, 126);
    add_open_packet(4, 0, 95 + link_offset[0], header_word(4, 404), 105);
    objects = '{object_word()};
    add_short_packet(4, 0, 109, header_word(4, 410), objects);
    expect_tm(109);

    // The slots lock again at their next earliest headers
    for (int n = 0; n < 3; n++) begin
      event_on_grid(2, 2, 160 + PERIOD * n, 214 + 6 * n);
      event_on_grid(4, 4, 155 + PERIOD * n, 416 + 6 * n);
    end
    run_case(330, 2);
  endtask

  task automatic case_late_first();
    case_name = "first event without its earliest header";
    clear_case();
    early_link(3);
    reset_cycles(0, 4);

    // Slot 2 on lane 0 loses the packet of link 3 in its first event. It
    // locks a cycle late and locks early at the next header of link 3.
    void'(add_event(0, 2, 40, 200));
    clear_link(0, 3, 40, 40 + EVT_LAST);
    expect_event(2, 0, 41, 0, 200);
    early_on_grid(0, 2, 100, 206, 1);
    for (int n = 2; n < 5; n++) event_on_grid(0, 2, 40 + PERIOD * n, 200 + 6 * n);

    // Slot 4 on lane 3: the header of link 3 has marker 0xA4
    void'(add_event(3, 4, 55, 400));
    spoil_header(3, 3, 55);
    expect_event(4, 3, 56, 0, 400);
    early_on_grid(3, 4, 115, 406, 1);
    for (int n = 2; n < 5; n++) event_on_grid(3, 4, 55 + PERIOD * n, 400 + 6 * n);
    run_case(340, 0);
  endtask

  task automatic case_late_after_unlock();
    case_name = "missing earliest header after an unlock";
    clear_case();
    early_link(8);
    reset_cycles(0, 4);

    // Three events on the grid, three off it by 20 cycles, which unlock the
    // slot, then one without link 8 and three whole events
    for (int n = 0; n < 3; n++) event_on_grid(5, 5, 30 + PERIOD * n, 500 + 6 * n);
    for (int n = 3; n < 6; n++) begin
      void'(add_event(5, 5, 50 + PERIOD * n, 500 + 6 * n));
      expect_tm(50 + PERIOD * n);
    end
    void'(add_event(5, 5, 410, 536));
    clear_link(5, 8, 410, 410 + EVT_LAST);
    expect_event(5, 5, 411, 0, 536);
    early_on_grid(5, 5, 470, 542, 1);
    for (int n = 8; n < 10; n++) event_on_grid(5, 5, 50 + PERIOD * n, 500 + 6 * n);

    // Slot 1 runs steadily on lane 1 alongside
    for (int n = 0; n < 10; n++) event_on_grid(1, 1, 45 + PERIOD * n, 101 + 6 * n);
    run_case(660, 3);
  endtask

  task automatic case_early_lock();
    logic [63:0] objects[$];
    int bad_link;
    case_name = "headers before the window";
    clear_case();
    early_link(8);
    bad_link = 0;
    link_offset[bad_link] = 4;
    reset_cycles(0, 4);

    // Slot 0: a lone header at grid + 52 on idle lane 5 is an error. So is
    // the whole event at grid + 53 on lane 5, because the whole events on
    // lane 0 put all its links in the record. Its words are discarded, the
    // window at 210 stays empty, and the event at 270 is claimed on the grid.
    event_on_grid(0, 0, 30, 1000);
    event_on_grid(0, 0, 90, 1006);
    objects = '{object_word()};
    add_short_packet(5, 5, 142, header_word(0, 1012), objects);
    expect_tm(142);
    event_on_grid(0, 0, 150, 1012);
    void'(add_event(5, 0, 203, 1018));
    expect_tm(203);
    event_on_grid(0, 0, 270, 1024);
    event_on_grid(0, 0, 330, 1030);

    // Slot 1: link 8 of the event on lane 4 at grid + 59 is in the record and
    // is an error. The rest of that event comes at grid + 60 and claims the
    // slot on time, and link 8 starts the next events on lane 4.
    event_on_grid(1, 1, 40, 1101);
    event_on_grid(1, 1, 100, 1107);
    void'(add_event(4, 1, 159, 1113));
    expect_tm(159);
    expect_event(1, 4, 160, 0, 1113);
    event_on_grid(4, 1, 220, 1119);
    event_on_grid(4, 1, 280, 1125);

    // Slot 2 on lane 2 has a header naming slot 3 at offset 4, which is
    // grid + 55 of slot 3 on a lane that carries an event
    for (int n = 0; n < 4; n++) begin
      int grid = 50 + PERIOD * n;
      int first;
      if (n == 1) first = add_event(2, 2, grid, 1202 + 6 * n, bad_link, 3, bad_link, 1309);
      else first = add_event(2, 2, grid, 1202 + 6 * n);
      expect_event(2, 2, grid, first, 1202 + 6 * n);
    end
    for (int n = 0; n < 4; n++) event_on_grid(3, 3, 59 + PERIOD * n, 1303 + 6 * n);
    run_case(400, 3);
  endtask

  task automatic case_early_two_lanes();
    case_name = "two lanes before the window";
    clear_case();
    early_link(6);
    reset_cycles(0, 4);

    // Slot 4 locks a cycle late on lane 4 without link 6. At the next event
    // link 6 of lane 4 names it in the same cycle as link 7 of a copy on idle
    // lane 1, which lacks link 6 and comes a cycle early. Link 7 is in the
    // record, so lane 1 cannot lock although it is the lower lane. Lane 4
    // locks early and the copy is an error.
    void'(add_event(4, 4, 30, 404));
    lose_packet(4, 6, 30);
    expect_event(4, 4, 31, 0, 404);
    early_on_grid(4, 4, 90, 410, 1);
    void'(add_event(1, 4, 89, 410, -1, 0, -1, 0, 4));
    lose_packet(1, 6, 89);
    expect_tm(90);
    event_on_grid(4, 4, 150, 416);
    event_on_grid(4, 4, 210, 422);

    // Slot 5 on lane 0, with a whole copy on the higher lane 5. Link 6 of
    // both lanes is missing from the record, and the lower lane locks.
    void'(add_event(0, 5, 40, 505));
    lose_packet(0, 6, 40);
    expect_event(5, 0, 41, 0, 505);
    early_on_grid(0, 5, 100, 511, 1);
    void'(add_event(5, 5, 100, 511, -1, 0, -1, 0, 4));
    expect_tm(100);
    event_on_grid(0, 5, 160, 517);
    event_on_grid(0, 5, 220, 523);
    run_case(300, 2);
  endtask

  task automatic case_lock_back();
    case_name = "copied headers before the window";
    clear_case();
    random_offsets();
    reset_cycles(0, 4);

    // Slot 2 runs on lane 2. A lone header with a wrong id on idle lane 4 at
    // grid - 3 is an error. So is one with the next id there a period later,
    // because link 6 sent the slot headers on lane 2 and is in its record.
    // The event on lane 2 is then claimed on the grid.
    event_on_grid(2, 2, 30, 202);
    event_on_grid(2, 2, 90, 208);
    put(147, 4 * N_LINKS + 6, header_word(2, 2222), 1'b1);
    expect_tm(147);
    event_on_grid(2, 2, 150, 214);
    put(207, 4 * N_LINKS + 6, header_word(2, 220), 1'b1);
    expect_tm(207);
    event_on_grid(2, 2, 210, 220);
    for (int n = 4; n < 7; n++) event_on_grid(2, 2, 30 + PERIOD * n, 202 + 6 * n);

    // Slot 3: a lone header with the next id at grid - 5 on its own lane comes
    // from link 11, which is in the record, so it is an error
    event_on_grid(3, 3, 40, 303);
    event_on_grid(3, 3, 100, 309);
    put(155, 3 * N_LINKS + 11, header_word(3, 315), 1'b1);
    expect_tm(155);
    event_on_grid(3, 3, 160, 315, 4);
    event_on_grid(3, 3, 220, 321);
    event_on_grid(3, 3, 280, 327);
    run_case(460, 3);
  endtask

  task automatic case_stray_marker();
    case_name = "stray words with the marker";
    clear_case();
    early_link(3);
    reset_cycles(0, 4);

    // Single-beat headers of the locked slot 2 on idle lane 3. The one 7
    // cycles after a counted one adds nothing, the one 16 cycles after counts.
    for (int n = 0; n < 4; n++) event_on_grid(2, 2, 40 + PERIOD * n, 202 + 6 * n);
    put(125, 3 * N_LINKS + 7, header_word(2, 214), 1'b1);
    put(132, 3 * N_LINKS + 13, header_word(2, 214), 1'b1);
    put(141, 3 * N_LINKS + 7, header_word(2, 214), 1'b1);
    expect_tm(125);
    expect_tm(141);

    // A single-beat header locks the unlocked slot 4 on lane 5 three cycles
    // before its first event, which is an error. The next event comes 3 cycles
    // into its window and locks the slot back with its own id.
    put(124, 5 * N_LINKS + 1, header_word(4, 4444), 1'b1);
    expect_event(4, 5, 124, 0, 4444);
    void'(add_event(4, 4, 127, 904));
    expect_tm(127);
    event_on_grid(4, 4, 187, 910);
    event_on_grid(4, 4, 247, 916);

    // A stray header of slot 2 with TLAST low on link 3 of lane 1 is
    // discarded and opens no packet, so link 3 of the slot 1 event 20 cycles
    // later is a header and claims the lane at offset 0
    event_on_grid(1, 1, 50, 301);
    event_on_grid(1, 1, 110, 307);
    put(150, 1 * N_LINKS + 3, header_word(2, 226), 1'b0);
    expect_tm(150);
    event_on_grid(1, 1, 170, 313);
    event_on_grid(1, 1, 230, 319);
    run_case(300, 4);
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

  task automatic case_stray_idle_lane();
    case_name = "stray header on the idle lane of the slot";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 2 runs on lane 0 with link 3 first. Words with the marker and TLAST
    // low on link 3 name slot 2 with an old id at grid + 40, + 55 and + 59.
    for (int n = 0; n < 5; n++) event_on_grid(0, 2, 40 + PERIOD * n, 200 + 6 * n);
    put(80, 0 * N_LINKS + 3, header_word(2, 200), 1'b0);
    put(155, 0 * N_LINKS + 3, header_word(2, 200), 1'b0);
    put(219, 0 * N_LINKS + 3, header_word(2, 200), 1'b0);
    expect_tm(80);
    expect_tm(155);
    expect_tm(219);
    run_case(360, 3);
  endtask

  task automatic case_stray_other_lane();
    case_name = "stray header on another lane or of another slot";
    clear_case();
    spaced_offsets(12);
    reset_cycles(0, 4);

    // Slot 1 alternates between lanes 1 and 3, and slot 5 runs on lane 5
    for (int n = 0; n < 6; n++) begin
      event_on_grid((n % 2 == 1) ? 3 : 1, 1, 30 + PERIOD * n, 100 + 6 * n);
      event_on_grid(5, 5, 55 + PERIOD * n, 505 + 6 * n);
    end

    // Strays on the first link of the lane that slot 1 takes next. Those of
    // slot 5 lie outside its window and the 7 cycles before it.
    put(85, 3 * N_LINKS + 12, header_word(1, 100), 1'b0);
    put(145, 1 * N_LINKS + 12, header_word(5, 511), 1'b0);
    put(205, 3 * N_LINKS + 12, header_word(1, 9999), 1'b0);
    put(329, 3 * N_LINKS + 12, header_word(5, 535), 1'b0);
    expect_tm(85);
    expect_tm(145);
    expect_tm(205);
    expect_tm(329);
    run_case(440, 4);
  endtask

  task automatic case_early_after_late_lock();
    case_name = "late first lock and the earliest link back";
    clear_case();
    spaced_offsets(3);
    link_offset[19] = 7;
    reset_cycles(0, 4);

    // Slot 2 on lane 0 without link 3 in its first event, vertex word at 6
    event_with_vertex(0, 2, 40, 200, 6);
    lose_packet(0, 3, 40);
    expect_event(2, 0, 41, 0, 200);
    event_with_vertex(0, 2, 100, 206, 6);
    expect_early(2, 0, 100, 206, 1);
    for (int n = 2; n < 6; n++) begin
      event_with_vertex(0, 2, 40 + PERIOD * n, 200 + 6 * n, 6);
      expect_event(2, 0, 40 + PERIOD * n, 0, 200 + 6 * n);
    end

    // Slot 5 on lane 5 keeps only link 19 at offset 7 in its first event, so
    // it locks 7 cycles late and then 7 cycles early
    void'(add_event(5, 5, 45, 500));
    void'(lose_below(5, 45, 7));
    expect_event(5, 5, 52, 0, 500);
    early_on_grid(5, 5, 105, 506, 7);
    for (int n = 2; n < 6; n++) event_on_grid(5, 5, 45 + PERIOD * n, 500 + 6 * n);
    run_case(420, 0);
  endtask

  task automatic case_early_after_unlock();
    case_name = "late lock after an unlock and the earliest link back";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Both slots run three events on the grid and three 20 cycles off it,
    // which unlocks them, and go on 20 cycles off
    for (int n = 0; n < 3; n++) begin
      event_on_grid(0, 2, 40 + PERIOD * n, 200 + 6 * n);
      event_on_grid(3, 4, 55 + PERIOD * n, 400 + 6 * n);
    end
    for (int n = 3; n < 6; n++) begin
      void'(add_event(0, 2, 60 + PERIOD * n, 200 + 6 * n));
      void'(add_event(3, 4, 75 + PERIOD * n, 400 + 6 * n));
      expect_tm(60 + PERIOD * n);
      expect_tm(75 + PERIOD * n);
    end

    // Slot 2: link 3 of the lock event has marker 0xA4
    void'(add_event(0, 2, 420, 236));
    spoil_header(0, 3, 420);
    expect_event(2, 0, 421, 0, 236);
    early_on_grid(0, 2, 480, 242, 1);
    event_on_grid(0, 2, 540, 248);
    event_on_grid(0, 2, 600, 254);

    // Slot 4: link 3 is lost in the lock event and the next one
    void'(add_event(3, 4, 435, 436));
    lose_packet(3, 3, 435);
    expect_event(4, 3, 436, 0, 436);
    void'(add_event(3, 4, 495, 442));
    lose_packet(3, 3, 495);
    expect_event(4, 3, 496, 0, 442);
    early_on_grid(3, 4, 555, 448, 1);
    event_on_grid(3, 4, 615, 454);
    run_case(690, 6);
  endtask

  task automatic case_lost_twice();
    case_name = "earliest link lost for two events after a lock";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 2 on lane 0: 206 is claimed on the late grid at offset 0, and
    // link 3 of 212 locks early
    event_with_vertex(0, 2, 40, 200, 6);
    lose_packet(0, 3, 40);
    expect_event(2, 0, 41, 0, 200);
    event_with_vertex(0, 2, 100, 206, 6);
    lose_packet(0, 3, 100);
    expect_event(2, 0, 101, 0, 206);
    event_with_vertex(0, 2, 160, 212, 6);
    expect_early(2, 0, 160, 212, 1);
    event_on_grid(0, 2, 220, 218);
    event_on_grid(0, 2, 280, 224);

    // Slot 5 on lane 5 sends nothing at the grid point after its late lock,
    // and link 3 is still missing from the record a period later
    void'(add_event(5, 5, 45, 500));
    lose_packet(5, 3, 45);
    expect_event(5, 5, 46, 0, 500);
    early_on_grid(5, 5, 165, 512, 1);
    event_on_grid(5, 5, 225, 518);
    event_on_grid(5, 5, 285, 524);
    run_case(360, 0);
  endtask

  task automatic case_late_claims();
    case_name = "late claims in a row keep the grid";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 2 on lane 0 loses link 3 in events 2 and 3, then in 5 to 7
    for (int n = 0; n < 9; n++) begin
      int grid = 40 + PERIOD * n;
      void'(add_event(0, 2, grid, 200 + 6 * n));
      if (n inside {2, 3, 5, 6, 7}) begin
        lose_packet(0, 3, grid);
        expect_event(2, 0, grid, 1, 200 + 6 * n);
      end else begin
        expect_event(2, 0, grid, 0, 200 + 6 * n);
      end
    end

    // Slot 4 on lane 3 has marker 0xA4 on link 3 in events 2 to 4
    for (int n = 0; n < 7; n++) begin
      int grid = 55 + PERIOD * n;
      void'(add_event(3, 4, grid, 400 + 6 * n));
      if (n inside {[2 : 4]}) begin
        spoil_header(3, 3, grid);
        expect_event(4, 3, grid, 1, 400 + 6 * n);
      end else begin
        expect_event(4, 3, grid, 0, 400 + 6 * n);
      end
    end
    run_case(600, 0);
  endtask

  task automatic case_stray_lock();
    case_name = "stray lock before the first event";
    clear_case();
    early_link(6);
    reset_cycles(0, 4);

    // Slot 4: a single-beat header on link 9 of lane 5 three cycles before the
    // first event locks the slot. Link 9 of lane 5 sends nothing else, so it
    // never shows a header at another count. The event joins the lock on lane
    // 5 and puts its links in the record, so the slot is not fresh. Every
    // later event is claimed 3 cycles late on the stray's grid and loses its
    // last 3 cycles. Only claiming headers reload the expected id. Event 406
    // claims with an id other than 4450, and event 412 continues from it, so
    // 412 still leaves with 4456 and the expected id is 418 from then on.
    put(97, 5 * N_LINKS + 9, header_word(4, 4444), 1'b1);
    expect_event(4, 5, 97, 0, 4444);
    void'(add_event(5, 4, 100, 400));
    lose_packet(5, 9, 100);
    for (int n = 1; n < 5; n++) begin
      void'(add_event(5, 4, 100 + PERIOD * n, 400 + 6 * n));
      lose_packet(5, 9, 100 + PERIOD * n);
      expect_event(4, 5, 97 + PERIOD * n, 3, (n < 3) ? 4444 + 6 * n : 400 + 6 * n);
    end

    // Slot 1: the stray is on the first link of lane 1 with TLAST low, so it
    // opens a packet and the first real header there is an object. The next
    // event is claimed by link 6 at count 3, and link 6 is recorded at count
    // 0, so the slot locks again there and the later events are on time.
    put(67, 1 * N_LINKS + 6, header_word(1, 100), 1'b0);
    expect_event(1, 1, 67, 0, 100);
    void'(add_event(1, 1, 70, 100));
    for (int n = 1; n < 5; n++) event_on_grid(1, 1, 70 + PERIOD * n, 100 + 6 * n);
    run_case(420, 0);
  endtask

  task automatic case_late_after_early();
    case_name = "late claim after an early lock";
    clear_case();
    early_link(8);
    reset_cycles(0, 4);

    // Slot 0 runs on lane 2, whose link 11 sends nothing. A single-beat
    // header with the next id on link 11 at grid + 57 locks the slot early.
    // The event at the old grid point joins it on lane 2 and puts its links
    // in the record, so the later events are claimed 3 cycles late on the
    // early grid.
    for (int n = 0; n < 7; n++) begin
      if (n < 3) event_on_grid(2, 0, 30 + PERIOD * n, 10 + 6 * n);
      else void'(add_event(2, 0, 30 + PERIOD * n, 10 + 6 * n));
      if (n > 3) expect_event(0, 2, 27 + PERIOD * n, 3, 10 + 6 * n);
      lose_packet(2, 11, 30 + PERIOD * n);
    end
    put(207, 2 * N_LINKS + 11, header_word(0, 28), 1'b1);
    expect_early(0, 2, 207, 28, 3);

    // Slot 3 on lane 4 loses link 8 in events 0 and 2. The early lock at
    // event 1 sees the whole event, so the second loss is claimed a cycle
    // late on the grid, and event 3 is on time.
    void'(add_event(4, 3, 45, 300));
    lose_packet(4, 8, 45);
    expect_event(3, 4, 46, 0, 300);
    early_on_grid(4, 3, 105, 306, 1);
    void'(add_event(4, 3, 165, 312));
    lose_packet(4, 8, 165);
    expect_event(3, 4, 165, 1, 312);
    event_on_grid(4, 3, 225, 318);
    event_on_grid(4, 3, 285, 324);
    event_on_grid(4, 3, 345, 330);
    run_case(460, 0);
  endtask

  task automatic case_long_late_run();
    case_name = "early lock after a long late run";
    clear_case();
    early_link(6);
    reset_cycles(0, 4);

    // Slots 1, 4 and 5 lose their first link in the lock event and in the
    // next 8, 5 and 6 events
    for (int n = 0; n < 9; n++) begin
      void'(add_event(1, 1, 30 + PERIOD * n, 100 + 6 * n));
      lose_packet(1, 6, 30 + PERIOD * n);
      expect_event(1, 1, 31 + PERIOD * n, 0, 100 + 6 * n);
    end
    early_on_grid(1, 1, 570, 154, 1);
    event_on_grid(1, 1, 630, 160);
    for (int n = 0; n < 6; n++) begin
      void'(add_event(4, 4, 50 + PERIOD * n, 400 + 6 * n));
      lose_packet(4, 6, 50 + PERIOD * n);
      expect_event(4, 4, 51 + PERIOD * n, 0, 400 + 6 * n);
    end
    early_on_grid(4, 4, 410, 436, 1);
    event_on_grid(4, 4, 470, 442);
    for (int n = 0; n < 7; n++) begin
      void'(add_event(5, 5, 65 + PERIOD * n, 500 + 6 * n));
      lose_packet(5, 6, 65 + PERIOD * n);
      expect_event(5, 5, 66 + PERIOD * n, 0, 500 + 6 * n);
    end
    early_on_grid(5, 5, 485, 542, 1);
    event_on_grid(5, 5, 545, 548);
    run_case(700, 0);
  endtask

  task automatic case_random_lost_headers();
    int zero_link;
    case_name = "random traffic with lost earliest headers";
    clear_case();
    reset_cycles(0, 4);
    zero_link = $urandom_range(0, N_OBJ - 1);
    for (int k = 0; k < N_OBJ; k++) link_offset[k] = $urandom_range(1, 7);
    link_offset[zero_link] = 0;

    // Each event is left out, loses the headers below a random offset or has
    // its first header spoiled, so a slot runs up to 7 cycles late. Slots 0
    // to 2 keep their lanes, and slots 3 to 5 take turns on lanes 3 to 5.
    for (int n = 0; n < 30; n++) begin
      for (int s = 0; s < N_SLOTS; s++) begin
        int lane = (s < 3) ? s : 3 + (s + n) % 3;
        int grid = grid_of(s, n);
        int id = 9000 + s + 6 * n;
        int draw = $urandom_range(0, 99);
        int cut = $urandom_range(1, 7);
        bit kept = 1'b0;
        if (draw < 5) continue;
        void'(add_event(lane, s, grid, id));
        if (draw < 35) begin
          kept = lose_below(lane, grid, cut);
        end else begin
          if (draw < 45) spoil_header(lane, zero_link, grid);
          kept = 1'b1;
        end

        // An event without headers is left out whole
        if (!kept) begin
          lose_packet(lane, `BRM_VTX_LINK, grid);
          continue;
        end
        plan_event(lane, s, grid, id);
      end
    end
    model_plan();
    run_case(grid_of(5, 30) + 40, tm_headers.size());
  endtask

  // Link 3 is at offset 0, link 4 at 3, link 5 at 5 and the rest at 6 or 7.
  // Slot 2 on lane 0 locks 5 cycles late, then early by 2 and by 3 at the
  // next two events. Slot 4 on lane 3 locks 3 cycles late on link 4, and the
  // rest of that event ends freshness. Its next event lacks links 3 and 4 and
  // is claimed 2 cycles late on that grid, and link 3 of the one after locks
  // it early by 3.
  task automatic case_early_twice();
    case_name = "early lock after a late or early lock";
    clear_case();
    for (int k = 0; k < N_OBJ; k++) link_offset[k] = $urandom_range(6, 7);
    link_offset[3] = 0;
    link_offset[4] = 3;
    link_offset[5] = 5;
    reset_cycles(0, 4);

    void'(add_event(0, 2, 40, 200));
    lose_packet(0, 3, 40);
    lose_packet(0, 4, 40);
    expect_event(2, 0, 45, 0, 200);
    void'(add_event(0, 2, 100, 206));
    lose_packet(0, 3, 100);
    expect_early(2, 0, 103, 206, 2);
    early_on_grid(0, 2, 160, 212, 3);
    event_on_grid(0, 2, 220, 218);

    void'(add_event(3, 4, 55, 400));
    lose_packet(3, 3, 55);
    expect_event(4, 3, 58, 0, 400);
    void'(add_event(3, 4, 115, 406));
    lose_packet(3, 3, 115);
    lose_packet(3, 4, 115);
    expect_event(4, 3, 118, 2, 406);
    early_on_grid(3, 4, 175, 412, 3);
    event_on_grid(3, 4, 235, 418);
    run_case(320, 0);
  endtask

  task automatic case_turns_on_lanes();
    case_name = "earliest link back on another lane";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 2 takes lanes 0, 1, 2 and so on. Its first event comes without
    // link 3 and locks a cycle late, and link 3 of the next one, on lane 1,
    // locks it early by 1.
    event_with_vertex(0, 2, 40, 200, 6);
    lose_packet(0, 3, 40);
    expect_event(2, 0, 41, 0, 200);
    event_with_vertex(1, 2, 100, 206, 6);
    expect_early(2, 1, 100, 206, 1);
    for (int n = 2; n < 9; n++) event_on_grid(n % N_LANES, 2, 40 + PERIOD * n, 200 + 6 * n);
    run_case(620, 0);
  endtask

  task automatic case_copy_refused();
    int lanes[3] = '{2, 3, 5};
    case_name = "copied on-time header on a lane the slot left";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 1 alternates between lanes 4 and 1. A copy of link 3's header with
    // the next id comes at grid + 55 on lane 4, and link 3 is in the record.
    // It is an error and opens no packet, and the next event claims lane 4 on
    // the grid.
    for (int n = 0; n < 6; n++)
      event_on_grid((n % 2 == 1) ? 4 : 1, 1, 30 + PERIOD * n, 101 + 6 * n);
    put(205, 4 * N_LINKS + 3, header_word(1, 119), 1'b0);
    expect_tm(205);

    // Slot 5 takes lanes 2, 3 and 5 in turn. The copy comes at grid + 54 on
    // lane 2, which slot 5 left one event before.
    for (int n = 0; n < 6; n++) event_on_grid(lanes[n%3], 5, 55 + PERIOD * n, 505 + 6 * n);
    put(349, 2 * N_LINKS + 3, header_word(5, 535), 1'b1);
    expect_tm(349);
    run_case(420, 2);
  endtask

  task automatic case_late_after_whole_lock();
    case_name = "late claims after a lock on a whole event";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 2 locks on the whole event 200 on lane 0. Event 206 lacks link 3
    // and is claimed a cycle late on the grid, so lane 0 is free from grid +
    // 32, where slot 4 claims it on time. Event 212 on lane 1 lacks link 3 too.
    event_on_grid(0, 2, 40, 200);
    void'(add_event(0, 2, 100, 206));
    lose_packet(0, 3, 100);
    expect_event(2, 0, 100, 1, 206);
    void'(add_event(1, 2, 160, 212));
    lose_packet(1, 3, 160);
    expect_event(2, 1, 160, 1, 212);
    event_on_grid(1, 2, 220, 218);
    event_on_grid(0, 2, 280, 224);
    event_on_grid(3, 4, 72, 400);
    event_on_grid(0, 4, 132, 406);
    event_on_grid(3, 4, 192, 412);
    event_on_grid(3, 4, 252, 418);

    // Slot 5 locks on a whole event, and the next five lack link 3
    event_on_grid(5, 5, 55, 500);
    for (int n = 1; n < 6; n++) begin
      void'(add_event(5, 5, 55 + PERIOD * n, 500 + 6 * n));
      lose_packet(5, 3, 55 + PERIOD * n);
      expect_event(5, 5, 55 + PERIOD * n, 1, 500 + 6 * n);
    end
    event_on_grid(5, 5, 415, 536);

    // Slot 0 locks late without link 3 and then early on a whole event on
    // lane 4. The next two events lack link 3 and are claimed a cycle late on
    // the early grid, and slot 3 takes lanes 4 and 2 right after their
    // windows.
    void'(add_event(4, 0, 45, 10));
    lose_packet(4, 3, 45);
    expect_event(0, 4, 46, 0, 10);
    early_on_grid(4, 0, 105, 16, 1);
    void'(add_event(4, 0, 165, 22));
    lose_packet(4, 3, 165);
    expect_event(0, 4, 165, 1, 22);
    void'(add_event(2, 0, 225, 28));
    lose_packet(2, 3, 225);
    expect_event(0, 2, 225, 1, 28);
    event_on_grid(4, 0, 285, 34);
    event_on_grid(2, 3, 77, 303);
    event_on_grid(2, 3, 137, 309);
    event_on_grid(4, 3, 197, 315);
    event_on_grid(2, 3, 257, 321);
    run_case(480, 0);
  endtask

  task automatic case_copy_idle_lane();
    case_name = "next header copied on an idle lane";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 2 runs whole events on lane 0. Copies of its next header from
    // links in the record come at grid + 55 on lane 1 with TLAST high and at
    // grid + 53 on lane 2 with TLAST low. Both lanes have carried nothing.
    for (int n = 0; n < 7; n++) event_on_grid(0, 2, 40 + PERIOD * n, 200 + 6 * n);
    put(335, 1 * N_LINKS + 3, header_word(2, 230), 1'b1);
    put(273, 2 * N_LINKS + 17, header_word(2, 224), 1'b0);
    expect_tm(335);
    expect_tm(273);
    run_case(500, 2, 2);
  endtask

  task automatic case_header_after_window();
    case_name = "next header at the end of another slot's window";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 2 runs whole events on lane 0 and slot 1 short ones on lane 1.
    // Link 7 of lane 1 names slot 2 with its next id in the last cycle of
    // slot 1's window, which goes to instance 1, and again a cycle later,
    // which is an error because link 7 is in the record.
    for (int n = 0; n < 7; n++) event_on_grid(0, 2, 40 + PERIOD * n, 200 + 6 * n);
    for (int n = 0; n < 6; n++) event_on_grid(1, 1, 64 + PERIOD * n, 101 + 6 * n, 4);
    put(275, 1 * N_LINKS + 7, header_word(2, 224), 1'b1);
    put(276, 1 * N_LINKS + 7, header_word(2, 224), 1'b1);
    expect_tm(276);

    // The same with TLAST low, so the frame ends link 7's packet, and with
    // link 12, which lane 1 never used for slot 2, beside it
    put(335, 1 * N_LINKS + 7, header_word(2, 230), 1'b0);
    put(336, 1 * N_LINKS + 7, header_word(2, 230), 1'b1);
    put(336, 1 * N_LINKS + 12, header_word(2, 230), 1'b1);
    expect_tm(336);
    run_case(460, 2, 3);
  endtask

  task automatic case_lone_stray_lock();
    case_name = "lone stray lock on another lane or the same lane";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 4: a single-beat header on idle lane 5 locks the slot 3 cycles
    // before its first event on lane 4. That event is an error and keeps
    // the record at one link, so the next event relocks the slot on time.
    put(97, 5 * N_LINKS + 9, header_word(4, 400), 1'b1);
    expect_event(4, 5, 97, 0, 400);
    void'(add_event(4, 4, 100, 400));
    expect_tm(100);
    for (int n = 1; n < 4; n++) event_on_grid(4, 4, 100 + PERIOD * n, 400 + 6 * n);

    // Slot 2: the single-beat header is on link 10 of lane 0, 2 cycles before
    // the first event there. That event joins the lock and its links enter
    // the record, so the slot is not fresh. Link 10 then sends its own header
    // at count 5 against a recorded 0, so the next event, claimed 2 cycles
    // late, locks the slot again and the later events are on time.
    put(98, 0 * N_LINKS + 10, header_word(2, 200), 1'b1);
    expect_event(2, 0, 98, 0, 200);
    void'(add_event(0, 2, 100, 200));
    for (int n = 1; n < 5; n++) event_on_grid(0, 2, 100 + PERIOD * n, 200 + 6 * n);
    run_case(420, 1);
  endtask

  task automatic case_stray_relock();
    case_name = "stray lock relocked by its own link";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 0: a single-beat header on link 8 of lane 0 locks the slot 3
    // cycles before the first event there, which joins it. Link 8 of that
    // event comes at count 4 against a recorded 0, so the next event, claimed
    // 3 cycles late by link 3 at its recorded count, locks again at offset 0.
    put(40, 0 * N_LINKS + 8, header_word(0, 1111), 1'b1);
    expect_event(0, 0, 40, 0, 1111);
    void'(add_event(0, 0, 43, 600));
    for (int n = 1; n < 5; n++) event_on_grid(0, 0, 43 + PERIOD * n, 600 + 6 * n);

    // Slot 1: the same with TLAST low. The stray's packet swallows link 8's
    // header of the first event, so the second event is claimed 3 cycles late
    // and leaves with the stray's id + 6. Its link 8 comes at count 4, and
    // the third event locks again.
    put(47, 1 * N_LINKS + 8, header_word(1, 2222), 1'b0);
    expect_event(1, 1, 47, 0, 2222);
    void'(add_event(1, 1, 50, 701));
    void'(add_event(1, 1, 110, 707));
    expect_event(1, 1, 107, 3, 2228);
    for (int n = 2; n < 5; n++) event_on_grid(1, 1, 50 + PERIOD * n, 701 + 6 * n);

    // Slot 2: a copy of link 3's header 2 cycles early on lane 2 with TLAST
    // high. Link 3 shows its header at count 2 in the joined event and claims
    // the next one at count 2, so that event locks again.
    put(60, 2 * N_LINKS + 3, header_word(2, 802), 1'b1);
    expect_event(2, 2, 60, 0, 802);
    void'(add_event(2, 2, 62, 802));
    for (int n = 1; n < 5; n++) event_on_grid(2, 2, 62 + PERIOD * n, 802 + 6 * n);

    // Slot 3: the same copy on idle lane 4. The event on lane 3 is an error
    // and the slot stays fresh, so the next event locks again.
    put(73, 4 * N_LINKS + 3, header_word(3, 903), 1'b1);
    expect_event(3, 4, 73, 0, 903);
    void'(add_event(3, 3, 75, 903));
    expect_tm(75);
    for (int n = 1; n < 5; n++) event_on_grid(3, 3, 75 + PERIOD * n, 903 + 6 * n);

    // Slot 4: a stray on link 3 of lane 5 with TLAST low swallows link 3's
    // header of the first event, and link 3 claims the next one at count 3
    // against a recorded 0, so that event locks again
    put(82, 5 * N_LINKS + 3, header_word(4, 4444), 1'b0);
    expect_event(4, 5, 82, 0, 4444);
    void'(add_event(5, 4, 85, 1004));
    for (int n = 1; n < 5; n++) event_on_grid(5, 4, 85 + PERIOD * n, 1004 + 6 * n);
    run_case(420, 1);
  endtask

  // A whole event with a short packet on link 3 and a second single-beat
  // header from link 3 at the given count
  function automatic void second_header(int lane, int slot, int grid, int id, int count);
    logic [63:0] objects[$];
    void'(add_event(lane, slot, grid, id));
    clear_link(lane, 3, grid, grid + EVT_LAST);
    add_short_packet(lane, 3, grid, header_word(slot, id), objects);
    put(grid + count, lane * N_LINKS + 3, header_word(slot, id), 1'b1);
    expect_event(slot, lane, grid, 0, id);
  endfunction

  // An event without link 3, claimed a cycle late on its grid
  function automatic void late_on_grid(int lane, int slot, int grid, int id);
    void'(add_event(lane, slot, grid, id));
    lose_packet(lane, 3, grid);
    expect_event(slot, lane, grid, 1, id);
  endfunction

  task automatic case_second_header();
    case_name = "second header of one link in a header window";
    clear_case();
    spaced_offsets(3);
    reset_cycles(0, 4);

    // Slot 2 on lane 2: link 3 sends a second header at count 7 of event 206.
    // Event 212 lacks link 3, and its claim a cycle late locks the slot
    // there. Link 3 of event 218 is then missing from the record and locks
    // early by 1.
    event_on_grid(2, 2, 40, 200);
    second_header(2, 2, 100, 206, 7);
    void'(add_event(2, 2, 160, 212));
    lose_packet(2, 3, 160);
    expect_event(2, 2, 161, 0, 212);
    early_on_grid(2, 2, 220, 218, 1);
    event_on_grid(2, 2, 280, 224);

    // Slot 3 on lane 3: a second header at count 8, past the header window
    // but inside the event window, raises the suspicion as well
    event_on_grid(3, 3, 50, 300);
    second_header(3, 3, 110, 306, 8);
    void'(add_event(3, 3, 170, 312));
    lose_packet(3, 3, 170);
    expect_event(3, 3, 171, 0, 312);
    early_on_grid(3, 3, 230, 318, 1);
    event_on_grid(3, 3, 290, 324);

    // Slot 4 on lane 4: the second header at count 5 is cleared by the
    // on-time claim of event 412, so event 418 is claimed a cycle late
    event_on_grid(4, 4, 60, 400);
    second_header(4, 4, 120, 406, 5);
    event_on_grid(4, 4, 180, 412);
    late_on_grid(4, 4, 240, 418);
    event_on_grid(4, 4, 300, 424);

    // Slot 5 on lane 5: the header at count 5 comes from idle lane 1, which
    // is an error and stays out of the record
    event_on_grid(5, 5, 70, 500);
    event_on_grid(5, 5, 130, 506);
    put(135, 1 * N_LINKS + 3, header_word(5, 506), 1'b1);
    expect_tm(135);
    late_on_grid(5, 5, 190, 512);
    event_on_grid(5, 5, 250, 518);
    event_on_grid(5, 5, 310, 524);
    run_case(420, 1);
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
    case_open_packet();
    case_frame_cut();
    case_stray_beats();
    case_marked_objects();
    case_reset_cut();
    case_late_first();
    case_late_after_unlock();
    case_early_lock();
    case_early_two_lanes();
    case_stray_marker();
    case_lock_back();
    case_stray_idle_lane();
    case_stray_other_lane();
    case_early_after_late_lock();
    case_early_after_unlock();
    case_lost_twice();
    case_late_claims();
    case_stray_lock();
    case_late_after_early();
    case_long_late_run();
    case_random_lost_headers();
    case_early_twice();
    case_turns_on_lanes();
    case_copy_refused();
    case_late_after_whole_lock();
    case_copy_idle_lane();
    case_header_after_window();
    case_lone_stray_lock();
    case_stray_relock();
    case_second_header();
    case_pulses();
    if (failed_cases.size() > 0) begin
      foreach (failed_cases[i]) $display("failed case: %s", failed_cases[i]);
      $fatal(1, "%0d of %0d cases failed", failed_cases.size(), n_cases);
    end
    $display("TEST PASSED tm_distributor: %0d cases, %0d event starts, %0d steered words", n_cases,
             n_events, n_words);
    $finish;
  end

endmodule
`default_nettype wire
