`default_nettype none
// Unit test of brm_event_seq against the event schedule
`include "brm_defs.vh"

module tb_event_seq;

  localparam int Seed = 20261220;
  localparam int Watchdog = 600000;

  // Port cycles from T0. Every unit registers its own copy of a strobe, so
  // the sequencer sends it one cycle ahead of the schedule.
  localparam int TFlags = `BRM_T_FLAGS;
  localparam int TLink = `BRM_T_FLAGS;
  localparam int TClose = `BRM_T_CLOSE - 1;
  localparam int TReportValid = `BRM_T_REPORT - 1;
  localparam int TReport = `BRM_T_REPORT;
  localparam int TOverrun = `BRM_T_REPORT;
  localparam int TLoad = `BRM_T_LOAD - 1;
  localparam int SlotPeriod = `BRM_SLOT_PERIOD;
  localparam int TOut = `BRM_T_OUT_FIRST - 2;
  localparam int OutBeats = `BRM_OUT_BEATS;
  localparam int Period = `BRM_EVENT_PERIOD;
  localparam int HdrLast = `BRM_HDR_WINDOW - 1;
  localparam int EvtLast = `BRM_EVT_WINDOW - 1;
  localparam int Deadline = `BRM_T_DEADLINE;
  localparam int Retire = TOut + OutBeats + 8;

  // One planned start. Spacing counts from the T0 of the previous planned
  // start, and a stray start leaves that T0 where it was.
  typedef struct {
    int spacing;
    int offset;
    int advance;
    bit stray;
  } start_step;

  class event_rec;
    int        t0;
    int        start;
    bit [31:0] id;
    bit [ 2:0] slot;
    bit        epoch;
    bit [20:0] link_crc;
    bit [20:0] link_framing;
    bit [20:0] link_id;
    bit [ 9:0] zpv;
    bit        zpv_valid;
    bit        overrun;
    bit        trunc;
    int        ctx           = -1;
    bit        loaded;
    bit        retired;
    bit        give_way;
    int        link_count;
    int        close_count;
    int        load_count;
    int        pop_count;
    int        out_count;
    int        retire_count;

    function bit [15:0] flags();
      bit [15:0] f = '0;
      f[`BRM_FLAG_CRC] = |link_crc[19:0];
      f[`BRM_FLAG_FRAMING] = |link_framing[19:0];
      f[`BRM_FLAG_ID] = |link_id[19:0];
      f[`BRM_FLAG_VERTEX] = link_crc[20] | link_framing[20] | link_id[20];
      f[`BRM_FLAG_OVERRUN] = overrun;
      f[`BRM_FLAG_TRUNC] = trunc;
      f[`BRM_FLAG_EPOCH] = epoch;
      f[`BRM_FLAG_ERROR]   = f[`BRM_FLAG_CRC] | f[`BRM_FLAG_FRAMING] | f[`BRM_FLAG_ID] |
                             f[`BRM_FLAG_VERTEX] | f[`BRM_FLAG_OVERRUN];
      return f;
    endfunction
  endclass

  // DUT
  logic        clk = 1'b0;
  logic        rst_n;
  logic        s_evt_valid;
  logic [31:0] s_evt_id;
  logic [ 2:0] s_evt_slot;
  logic [ 2:0] s_evt_offset;
  logic [ 2:0] s_evt_advance;
  logic        cfg_epoch;
  logic        rx_start;
  logic [31:0] rx_id;
  logic [ 2:0] rx_slot;
  logic        rx_win_hdr;
  logic        rx_win_evt;
  logic        rx_deadline;
  logic [19:0] rx_err_crc;
  logic [19:0] rx_err_framing;
  logic [19:0] rx_err_id;
  logic        vtx_err_crc;
  logic        vtx_err_framing;
  logic        vtx_err_id;
  logic [ 9:0] vtx_zpv;
  logic        vtx_zpv_valid;
  logic        ev_event;
  logic        ev_link_valid;
  logic [20:0] ev_link_crc;
  logic [20:0] ev_link_framing;
  logic [20:0] ev_link_id;
  logic        rgn_close;
  logic        rpt_valid;
  logic [17:0] rpt_overrun;
  logic        rpt_truncated;
  logic        ev_overrun;
  logic        load_start;
  logic [ 1:0] load_slot;
  logic [ 2:0] load_pop;
  logic [ 2:0] load_ctx;
  logic        load_epoch;
  logic [ 9:0] load_zpv;
  logic        load_zpv_valid;
  logic        out_start;
  logic        out_retire;
  logic [ 2:0] out_ctx;
  logic [31:0] out_id;
  logic [15:0] out_flags;
  logic        ev_flagged;

  brm_event_seq dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_evt_valid    (s_evt_valid),
      .s_evt_id       (s_evt_id),
      .s_evt_slot     (s_evt_slot),
      .s_evt_offset   (s_evt_offset),
      .s_evt_advance  (s_evt_advance),
      .cfg_epoch      (cfg_epoch),
      .rx_start       (rx_start),
      .rx_id          (rx_id),
      .rx_slot        (rx_slot),
      .rx_win_hdr     (rx_win_hdr),
      .rx_win_evt     (rx_win_evt),
      .rx_deadline    (rx_deadline),
      .rx_err_crc     (rx_err_crc),
      .rx_err_framing (rx_err_framing),
      .rx_err_id      (rx_err_id),
      .vtx_err_crc    (vtx_err_crc),
      .vtx_err_framing(vtx_err_framing),
      .vtx_err_id     (vtx_err_id),
      .vtx_zpv        (vtx_zpv),
      .vtx_zpv_valid  (vtx_zpv_valid),
      .ev_event       (ev_event),
      .ev_link_valid  (ev_link_valid),
      .ev_link_crc    (ev_link_crc),
      .ev_link_framing(ev_link_framing),
      .ev_link_id     (ev_link_id),
      .rgn_close      (rgn_close),
      .rpt_valid      (rpt_valid),
      .rpt_overrun    (rpt_overrun),
      .rpt_truncated  (rpt_truncated),
      .ev_overrun     (ev_overrun),
      .load_start     (load_start),
      .load_slot      (load_slot),
      .load_pop       (load_pop),
      .load_ctx       (load_ctx),
      .load_epoch     (load_epoch),
      .load_zpv       (load_zpv),
      .load_zpv_valid (load_zpv_valid),
      .out_start      (out_start),
      .out_retire     (out_retire),
      .out_ctx        (out_ctx),
      .out_id         (out_id),
      .out_flags      (out_flags),
      .ev_flagged     (ev_flagged)
  );

  always #5 clk = ~clk;

  // Model state
  event_rec  events              [$];
  start_step plan                [$];
  bit        rst_hist            [int];
  int        cycle_count = 0;
  int        last_t0 = -1;
  int        last_start = -1;
  int        last_out = -1;
  int        grid_t0 = 0;
  int        next_t0 = 0;
  int        next_start = -1;
  int        next_offset = 0;
  int        next_advance = 0;
  bit        next_stray = 1'b0;
  int        mode = 0;
  int        lock_shift = 0;
  int        reset_at = -1;
  int        reset_len = 0;
  int        reset_advance = 0;
  bit        reset_random = 1'b0;
  int        n_starts = 0;
  int        n_accepted = 0;
  int        n_ignored = 0;
  int        n_advanced = 0;
  int        n_gave_way = 0;
  int        n_strays = 0;
  int        n_outputs = 0;
  int        n_flagged = 0;
  int        n_retired = 0;
  int        n_resets = 0;
  int        n_lost = 0;

  function automatic bit [31:0] sparse(int width, int odds);
    bit [31:0] v = '0;
    for (int i = 0; i < width; i++) v[i] = ($urandom % odds) == 0;
    return v;
  endfunction

  // Random starts. Mode 0 keeps the 60-cycle grid, mode 1 adds gaps, mode 2
  // also places starts closer than the period, and mode 3 moves the grid as
  // the distributor's locks do.
  function automatic start_step random_step();
    start_step s;
    int draw;
    s.spacing = Period;
    s.offset  = int'($urandom % 8);
    s.advance = 0;
    s.stray   = 1'b0;
    case (mode)
      0: ;
      1: s.spacing = Period + int'($urandom % 40);
      2: s.spacing = 20 + int'($urandom % 80);
      default: begin
        // A late lock puts the grid up to 7 cycles late, and an early lock
        // takes that back one period or two after the newest event
        draw = int'($urandom % 16);
        if (draw < 2) begin
          lock_shift = 1 + int'($urandom % 7);
          s.spacing  = Period + lock_shift;
          s.offset   = 0;
        end else if (draw < 5 && lock_shift > 0) begin
          s.advance  = 1 + int'($urandom % lock_shift);
          s.spacing  = (($urandom % 4) == 0 ? 2 * Period : Period) - s.advance;
          s.offset   = 0;
          lock_shift = 0;
        end else if (($urandom % 8) == 0) begin
          s.spacing = 2 * Period;
        end
      end
    endcase
    return s;
  endfunction

  function automatic void plan_next();
    start_step s;
    s            = (plan.size() != 0) ? plan.pop_front() : random_step();
    next_t0      = grid_t0 + s.spacing;
    next_offset  = s.offset;
    next_start   = next_t0 + s.offset;
    next_advance = s.advance;
    next_stray   = s.stray;
    if (!s.stray) grid_t0 = next_t0;
  endfunction

  function automatic void push_step(int spacing, int offset, int advance, bit stray);
    start_step s;
    s.spacing = spacing;
    s.offset  = offset;
    s.advance = advance;
    s.stray   = stray;
    plan.push_back(s);
  endfunction

  task automatic fail(string what, string detail);
    $display("FAIL cycle %0d: %s: %s", cycle_count, what, detail);
    $fatal(1, "tb_event_seq mismatch");
  endtask

  // Check the outputs of cycle n
  task automatic check_cycle(int n);
    bit exp_start = 0;
    bit exp_link = 0;
    bit exp_close = 0;
    bit exp_overrun = 0;
    bit exp_load = 0;
    bit [2:0] exp_pop = '0;
    bit exp_retire = 0;
    bit exp_out = 0;
    event_rec latest = null;
    event_rec window_ev = null;
    event_rec link_ev = null;
    event_rec close_ev = null;
    event_rec load_ev = null;
    event_rec out_ev = null;
    int load_index = 0;
    int beat_time;
    int due_link = 0;
    int due_close = 0;
    int due_pop = 0;
    int due_out = 0;
    bit exp_hdr = 0;
    bit exp_evt = 0;
    bit exp_deadline = 0;
    bit [15:0] out_error = '0;

    foreach (events[i]) begin
      event_rec e = events[i];
      if (e.start == n) exp_start = 1;
      if (e.start <= n) window_ev = e;
      if (e.start + 1 <= n) latest = e;
      if (e.t0 + TLink == n) begin
        exp_link = 1;
        link_ev  = e;
        due_link++;
      end
      if (e.t0 + TClose == n) begin
        exp_close = 1;
        close_ev  = e;
        due_close++;
      end
      if (e.t0 + TOverrun == n && e.overrun) exp_overrun = 1;
      for (int j = 0; j < 3; j++) begin
        if (e.t0 + TLoad + SlotPeriod * j == n) begin
          exp_load   = !e.give_way;
          exp_pop[j] = 1;
          load_ev    = e;
          load_index = j;
          due_pop++;
        end
      end
      if (e.t0 + TOut == n) begin
        exp_retire = 1;
        exp_out    = !e.give_way;
        out_ev     = e;
        due_out++;
      end
    end

    // Accepted T0s stay 53 or more cycles apart, so two events never share
    // a strobe cycle, and one pulse always stands for one event
    if (due_link > 1 || due_close > 1 || due_pop > 1 || due_out > 1)
      fail("model", $sformatf(
           "two events due in one cycle (link %0d close %0d load %0d out %0d)",
           due_link,
           due_close,
           due_pop,
           due_out
           ));

    // The windows open with the start itself, and rx_id follows a cycle later
    if (window_ev != null) begin
      beat_time    = n - window_ev.t0;
      exp_hdr      = beat_time <= HdrLast;
      exp_evt      = beat_time <= EvtLast;
      exp_deadline = beat_time == Deadline;
    end
    if (latest != null) begin
      if (rx_id !== latest.id || rx_slot !== latest.slot)
        fail("rx_id/rx_slot", $sformatf(
             "expected %08x/%0d, observed %08x/%0d (start cycle %0d)",
             latest.id,
             latest.slot,
             rx_id,
             rx_slot,
             latest.start
             ));
    end

    if (rx_start !== exp_start || ev_event !== exp_start)
      fail("rx_start", $sformatf(
           "expected %0b, observed rx_start %0b ev_event %0b", exp_start, rx_start, ev_event));
    if (rx_win_hdr !== exp_hdr || rx_win_evt !== exp_evt || rx_deadline !== exp_deadline)
      fail("windows", $sformatf(
           "expected hdr/evt/deadline %0b%0b%0b, observed %0b%0b%0b",
           exp_hdr,
           exp_evt,
           exp_deadline,
           rx_win_hdr,
           rx_win_evt,
           rx_deadline
           ));

    if (ev_link_valid !== exp_link) fail("ev_link_valid", $sformatf("expected %0b", exp_link));
    if (exp_link && (ev_link_crc !== link_ev.link_crc || ev_link_framing !== link_ev.link_framing ||
                     ev_link_id !== link_ev.link_id))
      fail("ev_link flags", $sformatf(
           "T0 %0d expected crc %06x framing %06x id %06x, observed %06x %06x %06x",
           link_ev.t0,
           link_ev.link_crc,
           link_ev.link_framing,
           link_ev.link_id,
           ev_link_crc,
           ev_link_framing,
           ev_link_id
           ));
    if (exp_link) link_ev.link_count++;

    if (rgn_close !== exp_close)
      fail("rgn_close", $sformatf(
           "expected %0b%s", exp_close, exp_close ? $sformatf(" for T0 %0d", close_ev.t0) : ""));
    if (exp_close) close_ev.close_count++;
    if (ev_overrun !== exp_overrun) fail("ev_overrun", $sformatf("expected %0b", exp_overrun));

    // An event that gave way keeps its bank pops and loads no region
    if (load_start !== exp_load)
      fail("load_start", $sformatf(
           "expected %0b%s",
           exp_load,
           exp_pop != 0 ? $sformatf(
               " for slot %0d of T0 %0d (gave way %0b)", load_index, load_ev.t0, load_ev.give_way
           ) : ""
           ));
    if (load_pop !== exp_pop)
      fail("load_pop", $sformatf("expected %03b, observed %03b", exp_pop, load_pop));
    if (exp_pop != 0) load_ev.pop_count++;
    if (exp_load) begin
      load_ev.load_count++;
      if (load_slot !== 2'(load_index) || load_epoch !== load_ev.epoch ||
          load_zpv_valid !== load_ev.zpv_valid || (load_ev.zpv_valid && load_zpv !== load_ev.zpv))
        fail("load fields", $sformatf(
             "T0 %0d expected slot %0d epoch %0b zpv %03x/%0b, observed %0d %0b %03x/%0b",
             load_ev.t0,
             load_index,
             load_ev.epoch,
             load_ev.zpv,
             load_ev.zpv_valid,
             load_slot,
             load_epoch,
             load_zpv,
             load_zpv_valid
             ));
      if (load_index == 0) begin
        load_ev.ctx = int'(load_ctx);
        load_ev.loaded = 1;
        foreach (events[i]) begin
          if (events[i] != load_ev && events[i].ctx == load_ev.ctx &&
              events[i].t0 + TOut >= load_ev.start)
            fail("load_ctx", $sformatf(
                 "context %0d shared by events with T0 %0d and %0d",
                 load_ctx,
                 events[i].t0,
                 load_ev.t0
                 ));
        end
      end else if (int'(load_ctx) != load_ev.ctx) begin
        fail("load_ctx", $sformatf(
             "slot %0d context %0d, slot 0 had %0d", load_index, load_ctx, load_ev.ctx));
      end
    end

    // Every event retires at its output cycle, and one that gave way starts
    // no output there. The pipelines copy the output fields with out_start,
    // so they are checked in that cycle, and the context must be the one of
    // the load.
    if (out_retire !== exp_retire)
      fail("out_retire", $sformatf(
           "expected %0b%s",
           exp_retire,
           exp_retire ? $sformatf(
               " for T0 %0d (gave way %0b)", out_ev.t0, out_ev.give_way
           ) : ""
           ));
    if (exp_retire) begin
      out_ev.retired = 1;
      out_ev.retire_count++;
      n_retired++;
    end
    if (out_start !== exp_out)
      fail("out_start", $sformatf(
           "expected %0b%s",
           exp_out,
           exp_retire ? $sformatf(
               " for T0 %0d (gave way %0b)", out_ev.t0, out_ev.give_way
           ) : ""
           ));
    if (out_start && last_out >= 0 && n - last_out < Period)
      fail("out_start", $sformatf("%0d cycles after the previous one", n - last_out));
    if (out_start) last_out = n;
    if (exp_out) begin
      out_ev.out_count++;
      out_error = out_ev.flags();
      n_outputs++;
      if (out_error[`BRM_FLAG_ERROR]) n_flagged++;
      if (out_id !== out_ev.id || out_flags !== out_error)
        fail("out_id/out_flags", $sformatf(
             "T0 %0d expected %08x/%04x, observed %08x/%04x",
             out_ev.t0,
             out_ev.id,
             out_error,
             out_id,
             out_flags
             ));
      if (!out_ev.loaded || int'(out_ctx) != out_ev.ctx)
        fail("out_ctx", $sformatf(
             "T0 %0d expected context %0d of its load, observed %0d", out_ev.t0, out_ev.ctx, out_ctx
             ));
    end
    if (ev_flagged !== (exp_out && out_error[`BRM_FLAG_ERROR]))
      fail("ev_flagged", $sformatf("observed %0b", ev_flagged));
  endtask

  // Drive the inputs of cycle n
  task automatic drive_cycle(int n);
    bit        rst_now;
    bit [19:0] crc;
    bit [19:0] framing;
    bit [19:0] id_err;
    bit [ 2:0] vtx;
    bit [ 9:0] zpv;
    bit        zpv_valid;
    bit        epoch;

    // Events are lost when the reset reaches the registers
    if (rst_hist.exists(n - 1) && !rst_hist[n-1]) begin
      if (events.size() != 0) n_lost += events.size();
      events.delete();
    end
    while (events.size() != 0 && events[0].t0 + Retire < n) begin
      event_rec e = events[0];
      if (!e.retired) fail("lost event", $sformatf("T0 %0d never reached out_retire", e.t0));
      if (e.link_count != 1 || e.close_count != 1 || e.pop_count != 3 ||
          e.load_count != (e.give_way ? 0 : 3) || e.out_count != (e.give_way ? 0 : 1) ||
          e.retire_count != 1)
        fail("strobe count", $sformatf(
             "T0 %0d (gave way %0b) had %0d flag samples, %0d closes, %0d pops, %0d loads, %0d output starts, %0d retires",
             e.t0,
             e.give_way,
             e.link_count,
             e.close_count,
             e.pop_count,
             e.load_count,
             e.out_count,
             e.retire_count
             ));
      void'(events.pop_front());
    end

    // Reset
    if (reset_random && reset_at < 0 && ($urandom % 900) == 0) begin
      reset_at  = n;
      reset_len = 1 + int'($urandom % 4);
    end
    rst_now = !(reset_at >= 0 && n >= reset_at && n < reset_at + reset_len);
    if (reset_at >= 0 && n == reset_at + reset_len) begin
      // First start in the first cycle after the reset. A start with an
      // advance has offset 0.
      n_resets++;
      reset_at      = -1;
      next_offset   = int'($urandom % 8);
      next_advance  = reset_advance;
      reset_advance = 0;
      if (next_advance != 0) next_offset = 0;
      next_start = n;
      next_t0    = n - next_offset;
      next_stray = 1'b0;
      grid_t0    = next_t0;
    end
    if (!rst_now) begin
      last_t0  = -1;
      last_out = -1;
    end
    rst_hist[n] = rst_now;
    rst_n <= rst_now;

    // Receiver flags and vertex change every cycle
    crc       = 20'(sparse(20, 256));
    framing   = 20'(sparse(20, 256));
    id_err    = 20'(sparse(20, 256));
    vtx       = 3'(sparse(3, 32));
    zpv       = 10'($urandom);
    zpv_valid = 1'($urandom);
    epoch     = 1'($urandom);
    rx_err_crc      <= crc;
    rx_err_framing  <= framing;
    rx_err_id       <= id_err;
    vtx_err_crc     <= vtx[0];
    vtx_err_framing <= vtx[1];
    vtx_err_id      <= vtx[2];
    vtx_zpv         <= zpv;
    vtx_zpv_valid   <= zpv_valid;
    cfg_epoch       <= epoch;

    // Close report, as the regionizer sends it
    rpt_valid       <= 1'b0;
    rpt_overrun     <= 18'(sparse(18, 4));
    rpt_truncated   <= 1'($urandom);
    foreach (events[i]) begin
      event_rec e = events[i];
      if (e.t0 + TFlags == n) begin
        e.link_crc     = {vtx[0], crc};
        e.link_framing = {vtx[1], framing};
        e.link_id      = {vtx[2], id_err};
        e.zpv          = zpv;
        e.zpv_valid    = zpv_valid;
      end

      // The report strobe leads its overrun and truncation fields by a cycle
      if (e.t0 + TReportValid == n) rpt_valid <= 1'b1;
      if (e.t0 + TReport == n) begin
        bit [17:0] overrun = 18'(sparse(18, 128));
        bit        trunc = 1'($urandom);
        rpt_overrun   <= overrun;
        rpt_truncated <= trunc;
        e.overrun = |overrun;
        e.trunc   = trunc;
      end
    end

    // Event start, with random fields between starts
    s_evt_valid   <= 1'b0;
    s_evt_id      <= $urandom;
    s_evt_slot    <= 3'($urandom);
    s_evt_offset  <= 3'($urandom);
    s_evt_advance <= 3'($urandom);
    if (n == next_start) begin
      bit [31:0] id = $urandom;
      bit [2:0] slot = 3'($urandom % 6);
      int t0 = n - next_offset;
      s_evt_valid   <= 1'b1;
      s_evt_id      <= id;
      s_evt_slot    <= slot;
      s_evt_offset  <= 3'(next_offset);
      s_evt_advance <= 3'(next_advance);
      last_start = n;
      n_starts++;
      if (rst_now && (last_t0 < 0 || n - last_t0 + next_advance >= Period + next_offset)) begin
        event_rec e = new();
        if (next_stray) fail("stimulus", "a stray start meets the start rule");

        // The newest event gives way to a start that only its advance lets in
        if (next_advance != 0) n_advanced++;
        if (last_t0 >= 0 && n - last_t0 < Period + next_offset) begin
          events[events.size()-1].give_way = 1'b1;
          n_gave_way++;
        end
        e.t0    = t0;
        e.start = n;
        e.id    = id;
        e.slot  = slot;
        e.epoch = epoch;
        events.push_back(e);
        last_t0 = t0;
        n_accepted++;
      end else begin
        n_ignored++;
        if (next_stray) n_strays++;
      end
      plan_next();
    end
  endtask

  task automatic step();
    @(posedge clk);
    // Outputs hold their random initial state until the first reset edge
    if (cycle_count > 0) check_cycle(cycle_count);
    cycle_count++;
    if (cycle_count > Watchdog) $fatal(1, "tb_event_seq watchdog at cycle %0d", cycle_count);
    drive_cycle(cycle_count);
  endtask

  task automatic run_until(int accepted);
    while (n_accepted < accepted) step();
  endtask

  // Run the planned starts, up to the last of them
  task automatic run_plan();
    int last;
    while (plan.size() != 0) step();
    last = next_start;
    while (cycle_count < last) step();
  endtask

  initial begin
    void'($urandom(Seed));

    // Reset with idle inputs
    reset_at  = 0;
    reset_len = 6;
    drive_cycle(0);
    while (reset_at >= 0) step();
    n_resets = 0;

    // Events on the 60-cycle grid, random offsets
    mode = 0;
    run_until(600);

    // Gaps between events
    mode = 1;
    plan_next();
    run_until(1000);

    // Resets under traffic
    mode = 0;
    reset_random = 1'b1;
    run_until(1400);
    while (reset_at >= 0) step();
    reset_random = 1'b0;

    // Early locks of every advance, one period after a late lock. The newest
    // event gives way.
    for (int advance = 1; advance <= 7; advance++) begin
      push_step(Period, int'($urandom % 8), 0, 0);
      push_step(Period + advance, 0, 0, 0);
      push_step(Period - advance, 0, advance, 0);
      push_step(Period, int'($urandom % 8), 0, 0);
    end

    // Runs of one to four events on the late grid, of which only the newest
    // gives way
    for (int run = 1; run <= 4; run++) begin
      for (int pass = 0; pass < 2; pass++) begin
        int advance = pass == 0 ? 7 : 1 + run;
        push_step(Period + advance, 0, 0, 0);
        for (int i = 1; i < run; i++) push_step(Period, int'($urandom % 8), 0, 0);
        push_step(Period - advance, 0, advance, 0);
        push_step(Period, int'($urandom % 8), 0, 0);
      end
    end

    // An early lock after an empty period comes at an age of 120 less its
    // advance, so nothing gives way. Two early locks in a row each make the
    // event before them give way.
    push_step(Period + 3, 0, 0, 0);
    push_step(2 * Period - 3, 0, 3, 0);
    push_step(Period, int'($urandom % 8), 0, 0);
    push_step(Period - 2, 0, 2, 0);
    push_step(Period - 5, 0, 5, 0);
    push_step(Period, int'($urandom % 8), 0, 0);
    run_plan();

    // Early locks after a reset: as the first start, where nothing gives
    // way, and one event after it
    for (int events_before = 0; events_before <= 1; events_before++) begin
      step();
      while (cycle_count != last_start) step();
      if (events_before == 0) begin
        reset_advance = 4;
      end else begin
        push_step(Period - 3, 0, 3, 0);
      end
      push_step(Period, int'($urandom % 8), 0, 0);
      reset_at  = cycle_count + 3;
      reset_len = 2;
      while (reset_at >= 0) step();
      run_plan();
    end
    repeat (Retire + 10) step();

    // Grid moved by late and early locks
    mode       = 3;
    lock_shift = 0;
    run_until(n_accepted + 800);

    // Starts closer than the period are ignored, those with an advance too
    // when age plus advance stays under the period. The checker asserts that
    // they never happen, so assertions are off for this phase.
    mode = 0;
    $assertoff;
    for (int advance = 1; advance <= 7; advance++) begin
      push_step(Period + advance, 0, 0, 0);
      push_step(Period - advance - 1, 0, advance, 1);
      push_step(Period - advance, 0, advance, 0);
      push_step(Period, int'($urandom % 8), 0, 0);
    end
    run_plan();
    if (n_strays != 7) $fatal(1, "tb_event_seq: %0d of 7 stray starts ignored", n_strays);
    mode = 2;
    plan_next();
    run_until(n_accepted + 300);
    mode = 0;
    plan_next();
    repeat (Period * 2) step();
    $asserton;
    run_until(n_accepted + 100);
    repeat (Retire + 10) step();

    if (n_ignored == 0 || n_resets == 0 || n_advanced == 0 || n_gave_way == 0)
      $fatal(
          1,
          "tb_event_seq: %0d ignored starts, %0d resets, %0d advanced starts and %0d events giving way, expected some of each",
          n_ignored,
          n_resets,
          n_advanced,
          n_gave_way
      );
    $display(
        "TEST PASSED %0d starts, %0d accepted, %0d ignored, %0d advanced (%0d events gave way), %0d retired, %0d outputs (%0d flagged), %0d resets (%0d events lost), %0d cycles",
        n_starts, n_accepted, n_ignored, n_advanced, n_gave_way, n_retired, n_outputs, n_flagged,
        n_resets, n_lost, cycle_count);
    $finish;
  end

endmodule
`default_nettype wire
