`default_nettype none
// Object link receiver unit testbench
`include "brm_defs.vh"

module tb_link_rx;

  localparam int Period = `BRM_EVENT_PERIOD;
  localparam int HdrLast = `BRM_HDR_WINDOW - 1;
  localparam int EvtLast = `BRM_EVT_WINDOW - 1;
  localparam int Deadline = `BRM_T_DEADLINE;
  localparam int FlagTime = `BRM_T_FLAGS;
  localparam int BeatDelay = 2;
  localparam int NumDut = 2;
  localparam int NumEvents = 480;
  localparam int FirstT0 = 20;
  localparam int LastCycle = FirstT0 + (NumEvents + 1) * Period;
  localparam int WatchdogCycles = LastCycle + 200;
  localparam int DefaultSeed = 20_001;

  typedef enum int {
    CASE_CLEAN,
    CASE_CRC,
    CASE_NO_HEADER,
    CASE_LATE_HEADER,
    CASE_HEADER_LAST,
    CASE_NO_TRAILER,
    CASE_TOO_MANY,
    CASE_STRAY_BEFORE,
    CASE_STRAY_AFTER,
    CASE_WRONG_ID,
    CASE_WRONG_SLOT,
    CASE_LATE_TRAILER,
    CASE_LATE_HEADER_LAST,
    CASE_RESET,
    NUM_CASES
  } case_e;

  // One event on the link
  class link_event;
    case_e kind;
    int t0;
    int offset;
    logic [31:0] id;
    logic [2:0] slot;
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
      s = $sformatf("case %s t0 %0d offset %0d id 0x%08h slot %0d beats:", kind.name(), t0, offset,
                    id, slot);
      foreach (beat_time[i])
        s = {s, $sformatf("\n    t=%0d data=%016h last=%0b", beat_time[i], beat_data[i],
                          beat_last[i])};
      if (reset_time >= 0) s = {s, $sformatf("\n    reset at t=%0d", reset_time)};
      return s;
    endfunction
  endclass

  // Expected or observed outcome of one event
  class rx_outcome;
    bit crc;
    bit framing;
    bit id;
    logic [46:0] obj_data[$];
    int obj_pos[$];
    int closes;
    bit obj_after_close;
    bit obj_with_close;
    int close_time = -1;

    function string describe();
      string s;
      s = $sformatf("flags crc %0b framing %0b id %0b, closes %0d (last at t=%0d), %0d objects",
                    crc, framing, id, closes, close_time, obj_data.size());
      if (obj_after_close) s = {s, ", object after close"};
      if (obj_with_close) s = {s, ", object and close in one cycle"};
      foreach (obj_data[i]) s = {s, $sformatf("\n    pos %0d data %012h", obj_pos[i], obj_data[i])};
      return s;
    endfunction
  endclass

  // CRC-32 over one link word
  function automatic logic [31:0] crc32_word(logic [31:0] crc, logic [63:0] word);
    for (int b = 63; b >= 0; b--)
      crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ word[b]) ? `BRM_CRC32_POLY : 32'h0);
    return crc;
  endfunction

  // Receiver rules, one beat at a time
  typedef enum int {
    RX_WAIT,
    RX_BODY,
    RX_DISCARD,
    RX_CLOSED
  } rx_state_e;

  function automatic rx_outcome model_rx(link_event ev, int limit);
    rx_outcome expected = new();
    rx_state_e state = RX_WAIT;
    logic [31:0] crc = `BRM_CRC32_INIT;
    int pos = 0;
    int close_beat = Deadline;

    foreach (ev.beat_time[i]) begin
      logic [63:0] word = ev.beat_data[i];
      logic last = ev.beat_last[i];
      logic [7:0] marker = word[`BRM_HDR_MARK];
      if (ev.beat_time[i] > EvtLast) begin
        expected.framing = 1;
        continue;
      end
      case (state)
        RX_WAIT: begin
          if (marker == `BRM_HDR_MARKER && ev.beat_time[i] <= HdrLast) begin
            if (last) begin
              expected.framing = 1;
              state = RX_CLOSED;
              close_beat = ev.beat_time[i];
            end else begin
              if (word[`BRM_HDR_ID] != ev.id || word[`BRM_HDR_SLOT] != ev.slot) expected.id = 1;
              crc = crc32_word(`BRM_CRC32_INIT, word);
              state = RX_BODY;
            end
          end else if (marker == `BRM_HDR_MARKER) begin
            expected.framing = 1;
            state = last ? RX_CLOSED : RX_DISCARD;
            if (last) close_beat = ev.beat_time[i];
          end else begin
            expected.framing = 1;
          end
        end
        RX_BODY: begin
          if (last) begin
            if (word[`BRM_TRL_MARK] != `BRM_TRL_MARKER) expected.framing = 1;
            if (word[`BRM_TRL_CRC] != crc) expected.crc = 1;
            state = RX_CLOSED;
            close_beat = ev.beat_time[i];
          end else if (pos < limit) begin
            expected.obj_data.push_back(word[`BRM_OBJ_PAYLOAD]);
            expected.obj_pos.push_back(pos);
            pos++;
            crc = crc32_word(crc, word);
          end else begin
            expected.framing = 1;
            state = RX_DISCARD;
          end
        end
        RX_DISCARD: begin
          if (last) begin
            state = RX_CLOSED;
            close_beat = ev.beat_time[i];
          end
        end
        default: expected.framing = 1;
      endcase
    end
    if (state != RX_CLOSED) expected.framing = 1;
    expected.closes = 1;

    // A beat takes two cycles to reach the flag register, and the close
    // marker leaves with it
    expected.close_time = close_beat + BeatDelay;
    return expected;
  endfunction

  // Word builders
  function automatic logic [63:0] header_word(logic [31:0] id, logic [2:0] slot);
    logic [63:0] word = '0;
    word[`BRM_HDR_MARK] = `BRM_HDR_MARKER;
    word[`BRM_HDR_SLOT] = slot;
    word[`BRM_HDR_ID] = id;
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
    logic [63:0] word = '0;
    word[`BRM_OBJ_PAYLOAD] = 47'(random_word());
    return word;
  endfunction

  function automatic logic [63:0] trailer_word(logic [31:0] crc);
    logic [63:0] word = '0;
    word[`BRM_TRL_MARK] = `BRM_TRL_MARKER;
    word[`BRM_TRL_CRC] = crc;
    return word;
  endfunction

  // Neither marker in the top byte
  function automatic logic [63:0] stray_word();
    logic [63:0] word = random_word();
    while (word[`BRM_HDR_MARK] == `BRM_HDR_MARKER || word[`BRM_HDR_MARK] == `BRM_TRL_MARKER)
      word[`BRM_HDR_MARK] = $urandom();
    return word;
  endfunction

  // Spread words from t_first on, with random TVALID gaps, ending by t_max
  function automatic void place(link_event ev, logic [63:0] words[$], logic lasts[$], int t_first,
                                int t_max);
    int slack = t_max - t_first - (words.size() - 1);
    int t = t_first;
    foreach (words[i]) begin
      int gap = 0;
      ev.add(t, words[i], lasts[i]);
      if (slack > 0 && $urandom_range(2) == 0) begin
        gap = $urandom_range(slack < 3 ? slack : 3, 1);
        slack -= gap;
      end
      t += 1 + gap;
    end
  endfunction

  // Header, objects and trailer with a correct CRC
  function automatic void packet(input logic [63:0] header, input int count,
                                 output logic [63:0] words[$], output logic lasts[$]);
    logic [31:0] crc = crc32_word(`BRM_CRC32_INIT, header);
    words = {header};
    lasts = {1'b0};
    for (int i = 0; i < count; i++) begin
      logic [63:0] obj = object_word();
      crc = crc32_word(crc, obj);
      words.push_back(obj);
      lasts.push_back(1'b0);
    end
    words.push_back(trailer_word(crc));
    lasts.push_back(1'b1);
  endfunction

  function automatic int random_count(int max_count);
    case ($urandom_range(5))
      0: return 0;
      1: return max_count;
      default: return $urandom_range(max_count);
    endcase
  endfunction

  function automatic link_event make_event(case_e kind, int index, logic [31:0] id,
                                           logic [2:0] slot, bit at_start);
    link_event ev = new();
    logic [63:0] words[$];
    logic lasts[$];
    logic [63:0] header;
    int t_header;
    int count;

    ev.kind = kind;
    ev.t0 = FirstT0 + index * Period;
    ev.offset = $urandom_range(3);
    ev.id = id;
    ev.slot = slot;
    if (at_start) ev.offset = 0;
    t_header = ev.offset;
    if ($urandom_range(1) == 0 && !at_start) t_header = $urandom_range(HdrLast, ev.offset);
    header = header_word(id, slot);
    count = random_count(`BRM_MAX_OBJ);

    case (kind)
      CASE_CLEAN: begin
        packet(header, count, words, lasts);
        place(ev, words, lasts, t_header, EvtLast);
      end
      CASE_CRC: begin
        int victim;
        int bit_index;
        if (count >= `BRM_MAX_OBJ) count = `BRM_MAX_OBJ - 1;
        packet(header, count + 1, words, lasts);
        victim = words.size() - 1;
        bit_index = $urandom_range(31);
        if (count > 0 && $urandom_range(1) == 0) begin
          victim = 1 + $urandom_range(count);
          bit_index = $urandom_range(`BRM_PAYLOAD_W - 1);
        end
        words[victim][bit_index] ^= 1'b1;
        place(ev, words, lasts, t_header, EvtLast);
      end
      CASE_NO_HEADER: begin
        packet(header, count, words, lasts);
        void'(words.pop_front());
        void'(lasts.pop_front());
        place(ev, words, lasts, t_header, EvtLast);
      end
      CASE_LATE_HEADER: begin
        packet(header, $urandom_range(10), words, lasts);
        place(ev, words, lasts, $urandom_range(12, HdrLast + 1), EvtLast);
      end
      CASE_HEADER_LAST: begin
        packet(header, count, words, lasts);
        lasts[0] = 1'b1;
        if ($urandom_range(3) == 0) begin
          words = {words[0]};
          lasts = {1'b1};
        end
        place(ev, words, lasts, t_header, EvtLast);
      end
      CASE_NO_TRAILER: begin
        packet(header, count, words, lasts);
        void'(words.pop_back());
        void'(lasts.pop_back());
        place(ev, words, lasts, t_header, EvtLast);
      end
      CASE_TOO_MANY: begin
        packet(header, `BRM_MAX_OBJ + 1 + $urandom_range(1), words, lasts);
        place(ev, words, lasts, ev.offset, EvtLast);
      end
      CASE_STRAY_BEFORE: begin
        int strays = 1 + $urandom_range(1);
        t_header = $urandom_range(HdrLast, ev.offset + strays);
        for (int i = 0; i < strays; i++) ev.add(ev.offset + i, stray_word(), 1'b0);
        packet(header, count > 16 ? 16 : count, words, lasts);
        place(ev, words, lasts, t_header, EvtLast);
      end
      CASE_STRAY_AFTER: begin
        int strays = 1 + $urandom_range(2);
        packet(header, count > 17 ? 17 : count, words, lasts);
        place(ev, words, lasts, t_header, EvtLast - strays);
        for (int i = 0; i < strays; i++)
          ev.add(ev.beat_time[ev.beat_time.size()-1] + 1, stray_word(), 1'($urandom_range(1)));
        // A stray beat just after the window still reaches the flags sampled at t=36
        if ($urandom_range(1) == 0) ev.add(Deadline + $urandom_range(1), stray_word(), 1'b0);
      end
      CASE_WRONG_ID: begin
        header[`BRM_HDR_ID] = id ^ (32'h1 << $urandom_range(31));
        packet(header, count, words, lasts);
        place(ev, words, lasts, t_header, EvtLast);
      end
      CASE_WRONG_SLOT: begin
        header[`BRM_HDR_SLOT] = 3'(slot + 1 + $urandom_range(6));
        packet(header, count, words, lasts);
        place(ev, words, lasts, t_header, EvtLast);
      end
      // A late header with TLAST closes the link at once. The rest of a
      // packet may follow, and must neither be forwarded nor close again.
      CASE_LATE_HEADER_LAST: begin
        int t_late = $urandom_range(EvtLast - 4, HdrLast + 1);
        ev.add(t_late, header, 1'b1);
        if ($urandom_range(1) == 0) begin
          packet(header, $urandom_range(3), words, lasts);
          void'(words.pop_front());
          void'(lasts.pop_front());
          place(ev, words, lasts, t_late + 1, EvtLast);
        end
      end
      CASE_LATE_TRAILER: begin
        logic [63:0] trailer;
        packet(header, count, words, lasts);
        void'(lasts.pop_back());
        trailer = words.pop_back();
        place(ev, words, lasts, t_header, EvtLast - 1);
        ev.add(Deadline + $urandom_range(1), trailer, 1'b1);
      end
      default: begin
        packet(header, count, words, lasts);
        place(ev, words, lasts, t_header, EvtLast);
        // Either inside the window or ending just before the next event's first beat
        ev.reset_time = ($urandom_range(1) == 0) ? 10 + $urandom_range(10) : Period - 3;
      end
    endcase
    return ev;
  endfunction

  // Clock, reset and link ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] s_axis_tdata = '0;
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tlast = 1'b0;
  logic rx_start = 1'b0;
  logic [31:0] rx_id = '0;
  logic [2:0] rx_slot = '0;
  logic rx_win_hdr = 1'b0;
  logic rx_win_evt = 1'b0;
  logic rx_deadline = 1'b0;

  logic unit_done = 1'b0;
  logic frontend_done;

  always #1 if (!unit_done) clk = ~clk;

  // Receivers behind the event sequencer, once the unit cases are done
  tb_link_rx_frontend u_frontend (
      .start(unit_done),
      .done (frontend_done)
  );

  logic m_obj_valid[NumDut];
  logic [46:0] m_obj_data[NumDut];
  logic [4:0] m_obj_pos[NumDut];
  logic m_eoe[NumDut];
  logic m_err_crc[NumDut];
  logic m_err_framing[NumDut];
  logic m_err_id[NumDut];
  int dut_limit[NumDut] = '{`BRM_MAX_OBJ, `BRM_MAX_MU_OBJ};

  brm_link_rx #(
      .MAX_OBJ(`BRM_MAX_OBJ)
  ) u_rx_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tlast (s_axis_tlast),
      .rx_start     (rx_start),
      .rx_id        (rx_id),
      .rx_slot      (rx_slot),
      .rx_win_hdr   (rx_win_hdr),
      .rx_win_evt   (rx_win_evt),
      .rx_deadline  (rx_deadline),
      .m_obj_valid  (m_obj_valid[0]),
      .m_obj_data   (m_obj_data[0]),
      .m_obj_pos    (m_obj_pos[0]),
      .m_eoe        (m_eoe[0]),
      .m_err_crc    (m_err_crc[0]),
      .m_err_framing(m_err_framing[0]),
      .m_err_id     (m_err_id[0])
  );

  brm_link_rx #(
      .MAX_OBJ(`BRM_MAX_MU_OBJ)
  ) u_rx_muon (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tlast (s_axis_tlast),
      .rx_start     (rx_start),
      .rx_id        (rx_id),
      .rx_slot      (rx_slot),
      .rx_win_hdr   (rx_win_hdr),
      .rx_win_evt   (rx_win_evt),
      .rx_deadline  (rx_deadline),
      .m_obj_valid  (m_obj_valid[1]),
      .m_obj_data   (m_obj_data[1]),
      .m_obj_pos    (m_obj_pos[1]),
      .m_eoe        (m_eoe[1]),
      .m_err_crc    (m_err_crc[1]),
      .m_err_framing(m_err_framing[1]),
      .m_err_id     (m_err_id[1])
  );

  // Watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Flags read zero in the first two cycles after every reset, because a beat
  // needs two cycles to reach them. A cycle is known to follow a reset only at
  // the next rising edge, so we check a cycle late on the kept flags as well.
  logic [1:0] rst_n_history = 2'b00;
  logic [2:0] flags_before[NumDut];
  int reset_flag_checks = 0;
  always @(posedge clk) rst_n_history <= {rst_n_history[0], rst_n};

  always @(negedge clk) begin
    for (int d = 0; d < NumDut; d++) begin
      logic [2:0] flags;
      flags = {m_err_crc[d], m_err_framing[d], m_err_id[d]};
      if (rst_n_history == 2'b01) begin
        if (flags_before[d] !== 3'b000 || flags !== 3'b000)
          $fatal(1, "dut %0d: flags crc/framing/id %b then %b after reset, expected all zero", d,
                 flags_before[d], flags);
        reset_flag_checks++;
      end
      flags_before[d] = flags;
    end
  end

  link_event events[NumEvents];
  rx_outcome observed[NumDut];
  int case_count[NUM_CASES];
  int checked_events = 0;
  int forwarded_objects = 0;
  int latest_close = 0;

  function automatic void fail(int dut, link_event ev, rx_outcome expected, rx_outcome obs,
                               string what);
    $display("MISMATCH (%s) receiver with MAX_OBJ=%0d: %s", what, dut_limit[dut], ev.describe());
    $display("  expected: %s", expected.describe());
    $display("  observed: %s", obs.describe());
    $fatal(1, "link receiver mismatch");
  endfunction

  function automatic void compare(int dut, link_event ev);
    rx_outcome expected = model_rx(ev, dut_limit[dut]);
    rx_outcome obs = observed[dut];
    if (obs.crc != expected.crc || obs.framing != expected.framing || obs.id != expected.id)
      fail(dut, ev, expected, obs, "flags at t=36");
    if (obs.closes != 1) fail(dut, ev, expected, obs, "close count");
    if (obs.close_time != expected.close_time) fail(dut, ev, expected, obs, "close time");
    if (obs.obj_after_close || obs.obj_with_close) fail(dut, ev, expected, obs, "close order");
    if (obs.obj_data.size() != expected.obj_data.size())
      fail(dut, ev, expected, obs, "object count");
    foreach (expected.obj_data[i])
      if (obs.obj_data[i] !== expected.obj_data[i] || obs.obj_pos[i] != expected.obj_pos[i])
        fail(dut, ev, expected, obs, "object data or position");
    forwarded_objects += obs.obj_data.size();
    if (obs.close_time > latest_close) latest_close = obs.close_time;
  endfunction

  // Stimulus and checks, one negedge per cycle
  initial begin
    link_event ev;
    link_event started;
    logic [2:0] slot;
    int seed;
    int resets;
    if (!$value$plusargs("seed=%d", seed)) seed = DefaultSeed;
    void'($urandom(seed));
    slot = 3'($urandom_range(`BRM_N_SLOTS - 1));

    for (int e = 0; e < NumEvents; e++) begin
      case_e kind;
      kind = CASE_CLEAN;
      if (e >= 4 && e % 2 == 1) kind = case_e'(1 + ((e / 2) % (NUM_CASES - 1)));
      events[e] = make_event(kind, e, 32'h0100_0000 + 6 * e, slot,
                             e > 0 && events[e-1].reset_time == Period - 3);
      case_count[kind]++;
      if (kind != CASE_CLEAN && kind != CASE_RESET) begin
        rx_outcome expected;
        expected = model_rx(events[e], `BRM_MAX_OBJ);
        if (!(expected.crc || expected.framing || expected.id))
          $fatal(1, "stimulus error: case leaves the event clean: %s", events[e].describe());
      end
    end
    for (int d = 0; d < NumDut; d++) observed[d] = new();

    for (int c = 0; c < LastCycle; c++) begin
      int e_in;
      int t_in;
      int e_out;
      @(negedge clk);

      // Outputs of this cycle belong to the event whose T0 is at least one cycle back
      e_out = (c - FirstT0 - 1) / Period;
      if (c - FirstT0 - 1 >= 0 && e_out < NumEvents) begin
        int t_out;
        t_out = c - FirstT0 - e_out * Period;
        for (int d = 0; d < NumDut; d++) begin
          if (m_obj_valid[d] && m_eoe[d]) observed[d].obj_with_close = 1;
          if (m_obj_valid[d]) begin
            if (observed[d].closes > 0) observed[d].obj_after_close = 1;
            observed[d].obj_data.push_back(m_obj_data[d]);
            observed[d].obj_pos.push_back(int'(m_obj_pos[d]));
          end
          if (m_eoe[d]) begin
            observed[d].closes++;
            observed[d].close_time = t_out;
          end
          if (t_out == FlagTime) begin
            observed[d].crc = m_err_crc[d];
            observed[d].framing = m_err_framing[d];
            observed[d].id = m_err_id[d];
          end
        end
        if (t_out == Period) begin
          if (events[e_out].reset_time < 0 || events[e_out].reset_time == Period - 3) begin
            for (int d = 0; d < NumDut; d++) compare(d, events[e_out]);
            checked_events++;
          end
          for (int d = 0; d < NumDut; d++) observed[d] = new();
        end
      end else if (c > 0) begin
        for (int d = 0; d < NumDut; d++)
          if (m_obj_valid[d] || m_eoe[d])
            $fatal(1, "receiver %0d drives an item at cycle %0d before any event", d, c);
      end

      // Link ports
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

      // Event sequencer timing, one cycle behind the ports
      rx_start = 1'b0;
      rx_deadline = 1'b0;
      for (int e = 0; e < NumEvents; e++)
        if (c == events[e].t0 + events[e].offset + 1) begin
          started = events[e];
          rx_start = 1'b1;
          rx_id = started.id;
          rx_slot = started.slot;
        end
      if (started != null) begin
        int t_reg;
        t_reg = c - 1 - started.t0;
        rx_win_hdr = (t_reg <= HdrLast);
        rx_win_evt = (t_reg <= EvtLast);
        rx_deadline = (t_reg == Deadline);

        // The sequencer is reset with the receiver and forgets the event
        if (started.reset_time >= 0 && t_reg >= started.reset_time) begin
          rx_win_hdr = 1'b0;
          rx_win_evt = 1'b0;
          rx_deadline = 1'b0;
        end
      end
    end

    $display("events per case:");
    for (int k = 0; k < NUM_CASES; k++) begin
      case_e kind;
      kind = case_e'(k);
      $display("  %-18s %0d", kind.name(), case_count[k]);
    end
    $display("latest close marker seen at t=%0d", latest_close);
    resets = 1;
    foreach (events[e]) if (events[e].reset_time >= 0) resets++;
    if (reset_flag_checks != NumDut * resets)
      $fatal(1, "flags checked after %0d of %0d resets", reset_flag_checks / NumDut, resets);
    unit_done = 1'b1;
    wait (frontend_done);
    $display(
        "TEST PASSED %0d events checked on 2 receivers, %0d objects forwarded, flags clear after %0d resets, front end passed",
        checked_events, forwarded_objects, resets);
    $finish;
  end

endmodule
`default_nettype wire
