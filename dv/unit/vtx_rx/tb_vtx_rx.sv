`default_nettype none
// Vertex receiver unit testbench
`include "brm_defs.vh"

module tb_vtx_rx;

  localparam int Period = `BRM_EVENT_PERIOD;
  localparam int EvtLast = `BRM_EVT_WINDOW - 1;
  localparam int Deadline = `BRM_T_DEADLINE;
  localparam int FlagTime = `BRM_T_FLAGS;
  localparam int NumEvents = 400;
  localparam int FirstT0 = 20;
  localparam int LastCycle = FirstT0 + (NumEvents + 1) * Period;
  localparam int WatchdogCycles = LastCycle + 200;
  localparam int DefaultSeed = 20_002;

  typedef enum int {
    CASE_CLEAN,
    CASE_MISSING,
    CASE_REPEATED,
    CASE_LATE,
    CASE_CORRUPT,
    CASE_WRONG_ID,
    CASE_NO_TLAST,
    CASE_RESET,
    NUM_CASES
  } case_e;

  class vtx_event;
    case_e kind;
    int t0;
    int offset;
    logic [31:0] id;
    int beat_time[$];
    logic [63:0] beat_data[$];
    logic beat_last[$];
    int reset_time = -1;

    function void add(int t, logic [63:0] data, logic last);
      beat_time.push_back(t);
      beat_data.push_back(data);
      beat_last.push_back(last);
    endfunction

    function string describe();
      string s;
      s = $sformatf("case %s t0 %0d offset %0d id 0x%08h beats:", kind.name(), t0, offset, id);
      foreach (beat_time[i])
        s = {s, $sformatf("\n    t=%0d data=%016h last=%0b", beat_time[i], beat_data[i],
                          beat_last[i])};
      if (reset_time >= 0) s = {s, $sformatf("\n    reset at t=%0d", reset_time)};
      return s;
    endfunction
  endclass

  class vtx_outcome;
    bit crc;
    bit framing;
    bit id;
    bit zpv_valid;
    logic [9:0] zpv;
    // Whether zpv_valid is defined for this event
    bit check_zpv;

    function string describe();
      return $sformatf("flags crc %0b framing %0b id %0b, zpv_valid %0b zpv %0d", crc, framing, id,
                       zpv_valid, $signed(zpv));
    endfunction
  endclass

  function automatic logic [7:0] crc8(logic [55:0] bits);
    logic [7:0] crc = `BRM_CRC8_INIT;
    for (int b = 55; b >= 0; b--)
      crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ bits[b]) ? `BRM_CRC8_POLY : 8'h0);
    return crc;
  endfunction

  function automatic logic [63:0] vertex_word(logic [31:0] id);
    logic [63:0] word = '0;
    word[`BRM_VTX_Z0] = 10'($urandom());
    word[`BRM_VTX_VALID] = ($urandom_range(3) != 0);
    word[`BRM_VTX_ID] = id[7:0];
    word[`BRM_VTX_CRC] = crc8(word[`BRM_VTX_CRC_COVER]);
    return word;
  endfunction

  // Vertex receiver rules
  function automatic vtx_outcome model_vtx(vtx_event ev);
    vtx_outcome expected = new();
    int in_window = 0;
    expected.check_zpv = 1;
    foreach (ev.beat_time[i]) begin
      logic [63:0] word = ev.beat_data[i];
      if (ev.beat_time[i] > EvtLast) begin
        expected.framing = 1;
      end else if (in_window > 0) begin
        expected.framing = 1;
        expected.check_zpv = 0;
        in_window++;
      end else begin
        in_window++;
        if (!ev.beat_last[i]) begin
          expected.framing = 1;
          expected.check_zpv = 0;
        end
        if (crc8(word[`BRM_VTX_CRC_COVER]) != word[`BRM_VTX_CRC]) expected.crc = 1;
        if (word[`BRM_VTX_ID] != ev.id[7:0]) expected.id = 1;
        expected.zpv_valid = !expected.crc && !expected.id && ev.beat_last[i] && word[`BRM_VTX_VALID];
        expected.zpv = word[`BRM_VTX_Z0];
      end
    end
    if (in_window == 0) expected.framing = 1;
    return expected;
  endfunction

  function automatic vtx_event make_event(case_e kind, int index, logic [31:0] id, bit at_start);
    vtx_event ev = new();
    logic [63:0] word;
    int t;
    ev.kind = kind;
    ev.t0 = FirstT0 + index * Period;
    ev.offset = $urandom_range(3);
    ev.id = id;
    word = vertex_word(id);
    if (at_start) ev.offset = 0;
    t = ($urandom_range(2) == 0 || at_start) ? ev.offset : $urandom_range(EvtLast, ev.offset);
    case (kind)
      CASE_CLEAN: ev.add(t, word, 1'b1);
      CASE_MISSING: ;
      CASE_REPEATED: begin
        t = $urandom_range(EvtLast - 1, ev.offset);
        ev.add(t, word, 1'b1);
        ev.add($urandom_range(EvtLast, t + 1), ($urandom_range(1) == 0) ? word : vertex_word(id),
               1'b1);
      end
      CASE_LATE: ev.add(Deadline + $urandom_range(1), word, 1'b1);
      CASE_CORRUPT: begin
        int bit_index;
        bit_index = $urandom_range(63);
        word[bit_index] = ~word[bit_index];
        ev.add(t, word, 1'b1);
      end
      CASE_WRONG_ID: begin
        word[`BRM_VTX_ID] = id[7:0] ^ (8'h1 << $urandom_range(7));
        word[`BRM_VTX_CRC] = crc8(word[`BRM_VTX_CRC_COVER]);
        ev.add(t, word, 1'b1);
      end
      CASE_NO_TLAST: ev.add(t, word, 1'b0);
      default: begin
        ev.add(t, word, 1'b1);
        // Either inside the window or ending just before the next event's word
        ev.reset_time = ($urandom_range(1) == 0) ? $urandom_range(EvtLast, 1) : Period - 3;
      end
    endcase
    return ev;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] s_axis_tdata = '0;
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tlast = 1'b0;
  logic rx_start = 1'b0;
  logic [31:0] rx_id = '0;
  logic rx_win_evt = 1'b0;
  logic rx_deadline = 1'b0;
  logic m_err_crc;
  logic m_err_framing;
  logic m_err_id;
  logic [9:0] m_zpv;
  logic m_zpv_valid;

  always #1 clk = ~clk;

  brm_vtx_rx u_vtx_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tlast (s_axis_tlast),
      .rx_start     (rx_start),
      .rx_id        (rx_id),
      .rx_win_evt   (rx_win_evt),
      .rx_deadline  (rx_deadline),
      .m_err_crc    (m_err_crc),
      .m_err_framing(m_err_framing),
      .m_err_id     (m_err_id),
      .m_zpv        (m_zpv),
      .m_zpv_valid  (m_zpv_valid)
  );

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Each half is its own draw, because Verilator makes one 64-bit call of
  // {$urandom, $urandom}.
  function automatic logic [63:0] random_word();
    logic [31:0] high;
    logic [31:0] low;
    high = $urandom;
    low  = $urandom;
    return {high, low};
  endfunction

  vtx_event events[NumEvents];
  int case_count[NUM_CASES];
  int checked_events = 0;
  int checked_cycles = 0;
  int valid_vertices = 0;
  vtx_outcome outcomes[NumEvents];
  vtx_outcome zero_outcome;
  int hold_from[NumEvents];
  int hold_to[NumEvents];
  int watch_to[NumEvents];
  int watched = 0;

  initial begin
    vtx_event ev;
    vtx_event started;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = DefaultSeed;
    void'($urandom(seed));

    for (int e = 0; e < NumEvents; e++) begin
      case_e kind;
      kind = CASE_CLEAN;
      if (e >= 2 && e % 2 == 1) kind = case_e'(1 + ((e / 2) % (NUM_CASES - 1)));
      events[e] = make_event(kind, e, 32'h0200_0003 + 6 * e,
                             e > 0 && events[e-1].reset_time == Period - 3);
      case_count[kind]++;
    end

    // Outputs are due from t = 36 until the next start reaches the receiver,
    // and read zero from a reset late in the event until then. An event with a
    // reset inside its window is not checked.
    zero_outcome = new();
    zero_outcome.check_zpv = 1;
    for (int e = 0; e < NumEvents; e++) begin
      outcomes[e] = model_vtx(events[e]);
      hold_from[e] = events[e].t0 + FlagTime;
      watch_to[e] = (e + 1 < NumEvents) ? events[e+1].t0 + events[e+1].offset + 1 : LastCycle;
      hold_to[e] = watch_to[e];
      if (events[e].reset_time == Period - 3) hold_to[e] = events[e].t0 + events[e].reset_time;
      else if (events[e].reset_time >= 0) hold_from[e] = watch_to[e] + 1;
    end

    for (int c = 0; c < LastCycle; c++) begin
      int e_in;
      int t_in;
      @(negedge clk);

      // Flags and vertex of the event in its window, every cycle
      while (watched < NumEvents && c > watch_to[watched]) watched++;
      if (watched < NumEvents && c >= hold_from[watched]) begin
        vtx_outcome expected;
        vtx_outcome obs;
        bit after_reset;
        ev = events[watched];
        after_reset = (c > hold_to[watched]);
        expected = after_reset ? zero_outcome : outcomes[watched];
        obs = new();
        obs.crc = m_err_crc;
        obs.framing = m_err_framing;
        obs.id = m_err_id;
        obs.zpv_valid = m_zpv_valid;
        obs.zpv = m_zpv;
        if (obs.crc !== expected.crc || obs.framing !== expected.framing ||
            obs.id !== expected.id ||
            (expected.check_zpv && obs.zpv_valid !== expected.zpv_valid) ||
            (expected.check_zpv && expected.zpv_valid && obs.zpv !== expected.zpv)) begin
          $display("MISMATCH vertex receiver at t = %0d%s: %s", c - ev.t0,
                   after_reset ? " after the reset" : "", ev.describe());
          $display("  expected: %s%s", expected.describe(),
                   expected.check_zpv ? "" : " (zpv not checked)");
          $display("  observed: %s", obs.describe());
          $fatal(1, "vertex receiver mismatch");
        end
        checked_cycles++;
        if (c == hold_from[watched]) begin
          checked_events++;
          if (expected.zpv_valid) valid_vertices++;
        end
      end

      rst_n = (c >= 4);
      s_axis_tvalid = 1'b0;
      s_axis_tdata = random_word();
      s_axis_tlast = 1'($urandom_range(1));
      e_in = (c - FirstT0) / Period;
      t_in = c - FirstT0 - e_in * Period;
      if (c >= FirstT0 && e_in < NumEvents) begin
        ev = events[e_in];
        foreach (ev.beat_time[i])
          if (ev.beat_time[i] == t_in) begin
            s_axis_tvalid = 1'b1;
            s_axis_tdata = ev.beat_data[i];
            s_axis_tlast = ev.beat_last[i];
          end
        if (ev.reset_time >= 0 && t_in >= ev.reset_time && t_in < ev.reset_time + 3) rst_n = 1'b0;
      end

      rx_start = 1'b0;
      rx_deadline = 1'b0;
      for (int e = 0; e < NumEvents; e++)
        if (c == events[e].t0 + events[e].offset + 1) begin
          started = events[e];
          rx_start = 1'b1;
          rx_id = started.id;
        end
      if (started != null) begin
        int t_reg;
        t_reg = c - 1 - started.t0;
        rx_win_evt = (t_reg <= EvtLast);
        rx_deadline = (t_reg == Deadline);
        if (started.reset_time >= 0 && t_reg >= started.reset_time) begin
          rx_win_evt = 1'b0;
          rx_deadline = 1'b0;
        end
      end
    end

    $display("events per case:");
    for (int k = 0; k < NUM_CASES; k++) begin
      case_e kind;
      kind = case_e'(k);
      $display("  %-14s %0d", kind.name(), case_count[k]);
    end
    $display("TEST PASSED %0d events checked over %0d cycles, %0d valid vertices", checked_events,
             checked_cycles, valid_vertices);
    $finish;
  end

endmodule
`default_nettype wire
