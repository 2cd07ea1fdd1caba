`default_nettype none
// Unit test of brm_spy
`include "brm_defs.vh"

module tb_spy #(
    parameter int NLinks = `BRM_N_LINKS
);
  localparam int NObj = NLinks - 1;
  localparam int Period = `BRM_EVENT_PERIOD;

  // Row layout: link words, then the TVALID and TLAST words, in whole macros
  localparam int ValidWord = 2 * NLinks;
  localparam int LastWord = ValidWord + 1;
  localparam int MemWords = (LastWord / 8 + 1) * 8;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                 rst_n;
  logic                 rst_n_reg;
  logic                 s_evt_valid;
  logic [         31:0] s_evt_id;
  logic [          2:0] s_evt_offset;
  logic [          2:0] s_evt_advance;
  logic [NLinks*64-1:0] live_tdata;
  logic [   NLinks-1:0] live_tvalid;
  logic [   NLinks-1:0] live_tlast;
  wire  [  NObj*64-1:0] obj_tdata;
  wire  [     NObj-1:0] obj_tvalid;
  wire  [     NObj-1:0] obj_tlast;
  wire  [         63:0] vtx_tdata;
  wire                  vtx_tvalid;
  wire                  vtx_tlast;
  wire  [         31:0] rx_id_out;
  logic                 out_start;
  wire                  out_playback;
  logic                 s_reg_wr;
  logic                 s_reg_rd;
  logic [         11:0] s_reg_addr;
  logic [         31:0] s_reg_wdata;
  logic [          3:0] s_reg_strb;
  wire  [         31:0] m_reg_rdata;
  wire                  m_reg_ready;
  wire                  m_reg_error;

  brm_spy #(
      .N_LINKS(NLinks)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n_reg),
      .s_evt_valid      (s_evt_valid),
      .s_evt_id         (s_evt_id),
      .s_evt_offset     (s_evt_offset),
      .s_evt_advance    (s_evt_advance),
      .s_axis_obj_tdata (live_tdata[NObj*64-1:0]),
      .s_axis_obj_tvalid(live_tvalid[NObj-1:0]),
      .s_axis_obj_tlast (live_tlast[NObj-1:0]),
      .s_axis_vtx_tdata (live_tdata[NLinks*64-1:NObj*64]),
      .s_axis_vtx_tvalid(live_tvalid[NLinks-1]),
      .s_axis_vtx_tlast (live_tlast[NLinks-1]),
      .m_axis_obj_tdata (obj_tdata),
      .m_axis_obj_tvalid(obj_tvalid),
      .m_axis_obj_tlast (obj_tlast),
      .m_axis_vtx_tdata (vtx_tdata),
      .m_axis_vtx_tvalid(vtx_tvalid),
      .m_axis_vtx_tlast (vtx_tlast),
      .rx_id            (32'h5555_0000),
      .m_rx_id          (rx_id_out),
      .out_start        (out_start),
      .m_out_playback   (out_playback),
      .s_reg_wr         (s_reg_wr),
      .s_reg_rd         (s_reg_rd),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_strb       (s_reg_strb),
      .m_reg_rdata      (m_reg_rdata),
      .m_reg_ready      (m_reg_ready),
      .m_reg_error      (m_reg_error),
      .cnt_clear        (1'b0)
  );

  // Stimulus record: beats of each cycle, and the T0 of every event
  longint cycle;
  longint t0;
  int checks;
  logic [NLinks*64-1:0] rec_tdata[Period];
  logic [NLinks-1:0] rec_tvalid[Period];
  logic [NLinks-1:0] rec_tlast[Period];
  bit recording;
  bit playing;
  int record_next;
  longint outs[$];
  bit played[$];
  int flagged;
  longint recorded_t0;
  int play_next;
  int discarded;
  int late_next;
  int late_queue[$];
  int advance_next;
  int advance_queue[$];
  int stray_age;
  int stray_advance;
  int strays;
  int left_kept;
  bit newest_live;
  longint last_start;
  int played_events;
  longint reset_clear_at;
  int start_offset;
  bit stage_wr;
  bit stage_rd;
  bit [11:0] stage_addr;
  bit [31:0] stage_wdata;
  bit [3:0] stage_strb;

  // Registered like the chip's instance reset, so it is random at the first edge
  always @(posedge clk) rst_n_reg <= rst_n;

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > 20000) $fatal(1, "watchdog at cycle %0d", cycle);

    // Model cleared by a datapath reset
    if (cycle == reset_clear_at) begin
      recording = 0;
      playing = 0;
      discarded = 0;
      recorded_t0 = 0;
      foreach (played[i]) played_events -= played[i];
      outs.delete();
      played.delete();
      newest_live = 0;
    end

    // Register bus
    s_reg_wr = stage_wr;
    s_reg_rd = stage_rd;
    s_reg_addr = stage_addr;
    s_reg_wdata = stage_wdata;
    s_reg_strb = stage_strb;
    stage_wr = 0;
    stage_rd = 0;

    // Event start and output start
    out_start = 0;
    s_evt_valid = (cycle - t0 == Period - advance_next + late_next);
    s_evt_offset = 0;
    s_evt_advance = 0;
    if (s_evt_valid) begin
      bit cut;

      // An advanced start inside a window ends its capture or playback
      cut = (advance_next != 0) && (recording || playing) && (cycle - t0 < Period);
      if (cut && recording) for (int r = int'(cycle - t0); r < Period; r++) rec_tvalid[r] = '0;
      if (cut && playing) begin
        left_kept = play_next;
        play_next = 0;
      end
      if (advance_next != 0 && outs.size() != 0) outs[outs.size()-1] -= advance_next;
      s_evt_advance = 3'(advance_next);
      advance_next = (advance_queue.size() != 0) ? advance_queue.pop_front() : 0;

      t0 = cycle - late_next;
      start_offset = late_next;
      s_evt_offset = 3'(late_next);
      late_next = (late_queue.size() != 0) ? late_queue.pop_front() : 0;
      recording = (record_next > 0);
      playing = (play_next > 0);
      if (record_next > 0) record_next--;
      if (play_next > 0) play_next--;
      if (recording) begin
        recorded_t0 = t0;
        for (int r = 0; r < start_offset; r++) rec_tvalid[r] = '0;
      end
      outs.push_back(t0 + `BRM_T_OUT_FIRST - 2);
      played.push_back(playing);
      played_events += playing;
      newest_live = !playing;
      last_start  = cycle;
    end else if (cycle - t0 >= Period) begin
      recording = 0;
      playing   = 0;
    end

    // A stray start fails the start rule and changes nothing
    if (!s_evt_valid && stray_age >= 0 && cycle - t0 == stray_age) begin
      s_evt_valid = 1;
      s_evt_advance = 3'(stray_advance);
      stray_age = -1;
      strays++;
    end
    s_evt_id  = 32'(t0);
    out_start = (outs.size() != 0 && outs[0] == cycle);

    // Live links
    for (int k = 0; k < NLinks; k++) begin
      logic [31:0] high;
      logic [31:0] low;
      live_tvalid[k] = ($urandom_range(2, 0) != 0);
      live_tlast[k] = 1'($urandom);

      // Both halves are drawn into narrow variables, because Verilator 5.052
      // makes one or two draws of a concatenation into a wide vector depending
      // on whether it unrolls the loop
      high = $urandom;
      low = $urandom;
      live_tdata[64*k+:64] = {high, low};
    end

    // Checks
    #1;
    if (out_start) begin
      void'(outs.pop_front());
      if (out_playback !== played.pop_front())
        $fatal(1, "playback flag %0d at the output start of cycle %0d", out_playback, cycle);
      flagged += out_playback;
    end
    if (playing && rx_id_out !== 32'(recorded_t0) && cycle > t0 + start_offset)
      $fatal(1, "played event checked against id %08h", rx_id_out);
    if (newest_live && cycle > last_start && cycle - t0 < Period && rx_id_out !== 32'h5555_0000)
      $fatal(1, "live event checked against id %08h at row %0d", rx_id_out, cycle - t0);

    if (recording && cycle - t0 < Period) begin
      rec_tdata[cycle-t0]  = live_tdata;
      rec_tvalid[cycle-t0] = live_tvalid;
      rec_tlast[cycle-t0]  = live_tlast;
    end

    if (playing && cycle - t0 < Period) begin
      int r;
      logic [NLinks-1:0] want_valid;
      r = int'(cycle - t0);
      want_valid = rec_tvalid[r];
      discarded += $countones(live_tvalid);
      for (int k = 0; k < NLinks; k++) begin
        logic played_valid;
        logic [63:0] played_data;
        played_valid = (k < NObj) ? obj_tvalid[k] : vtx_tvalid;
        played_data  = (k < NObj) ? obj_tdata[64*k+:64] : vtx_tdata;
        if (played_valid !== want_valid[k] ||
            (played_valid && played_data !== rec_tdata[r][64*k+:64]))
          $fatal(
              1,
              "row %0d link %0d played %0d %016h, recorded %0d %016h",
              r,
              k,
              played_valid,
              played_data,
              want_valid[k],
              rec_tdata[r][64*k+:64]
          );
        checks++;
      end
    end else begin
      if (obj_tdata !== live_tdata[NObj*64-1:0] || obj_tvalid !== live_tvalid[NObj-1:0])
        $fatal(1, "live links not passed through at cycle %0d", cycle);
    end
  endtask

  task automatic access (bit write, bit [5:0] word, bit [31:0] data, bit [3:0] strb,
                         output bit [31:0] rdata, output bit err);
    stage_wr = write;
    stage_rd = !write;
    stage_addr = {4'hC, word, 2'b00};
    stage_wdata = data;
    stage_strb = strb;
    do tick(); while (!m_reg_ready);
    rdata = m_reg_rdata;
    err   = m_reg_error;
  endtask

  // The answer comes one cycle after the strobe, three for an accepted
  // SPY_DATA access and nine for a PLAY write
  task automatic expect_reg(bit write, bit [5:0] word, bit [31:0] data, bit [31:0] expected,
                            bit expect_err);
    bit [31:0] value;
    bit err;
    longint strobe;
    int latency;
    latency = 1;
    if (word == 6 && !expect_err) latency = 3;
    if (write && word == 0 && data[3:0] == 4'h2 && !expect_err) latency = 9;
    strobe = cycle + 1;
    access (write, word, data, 4'hF, value, err);
    if (err != expect_err || (!write && value != expected))
      $fatal(
          1,
          "word %0d: read %08h error %0d, expected %08h error %0d",
          word,
          value,
          err,
          expected,
          expect_err
      );
    if (cycle - strobe != latency)
      $fatal(
          1,
          "%s of word %0d answered %0d cycles after its strobe, expected %0d",
          write ? "write" : "read",
          word,
          cycle - strobe,
          latency
      );
    checks++;
  endtask

  // Three cycles of reset from the current cycle. The spy leaves its window
  // in the second cycle, when the registered reset reaches it.
  task automatic pulse_reset();
    rst_n = 0;
    reset_clear_at = cycle + 2;
    repeat (3) tick();
    rst_n = 1;
    repeat (2) tick();
  endtask

  // Every word of a row that a capture writes, all zero
  task automatic check_row_empty(int row);
    for (int word = 0; word < MemWords; word++) begin
      if (word < 4 || word >= ValidWord - 2) begin
        expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'(word)}, 0, 0);
        expect_reg(0, 6, 0, 0, 0);
      end
    end
  endtask

  // SPY_STATUS must show idle with done within limit cycles
  task automatic wait_done(int limit);
    bit [31:0] value;
    bit err;
    longint from;
    from = cycle;
    do access (0, 1, 0, 4'hF, value, err); while (value != 32'h100 && cycle - from < limit);
    if (value != 32'h100)
      $fatal(1, "SPY_STATUS %08h, not idle with done %0d cycles after cycle %0d", value, limit, from);
  endtask

  // TVALID, TLAST and the first data word of a row against the record
  task automatic check_row(int row);
    expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'(ValidWord)}, 0, 0);
    expect_reg(0, 6, 0, 32'(rec_tvalid[row]), 0);
    expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'(LastWord)}, 0, 0);
    expect_reg(0, 6, 0, 32'(rec_tvalid[row] & rec_tlast[row]), 0);
    expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'd0}, 0, 0);
    expect_reg(0, 6, 0, rec_tdata[row][31:0] & {32{rec_tvalid[row][0]}}, 0);
  endtask

  initial begin
    bit [31:0] value;
    bit err;
    cycle = 0;
    t0 = 20;
    stray_age = -1;
    rst_n = 0;
    repeat (5) tick();
    rst_n = 1;
    repeat (70) tick();

    // Capture the next window
    expect_reg(1, 0, 32'h1, 0, 0);
    expect_reg(0, 6, 0, 0, 1);
    record_next = 1;
    do tick(); while (!s_evt_valid);
    expect_reg(0, 0, 0, 0, 0);
    while (cycle - t0 != Period - 1) tick();
    repeat (3) tick();
    expect_reg(0, 1, 0, 32'h100, 0);
    expect_reg(0, 2, 0, 32'(recorded_t0), 0);

    // SPY_CTRL is write-only and reads zero without an error
    expect_reg(0, 0, 0, 0, 0);

    // Window words against the record
    for (int row = 0; row < Period; row += 7) begin
      for (int word = ValidWord - 2; word <= LastWord; word++) begin
        bit [31:0] want;
        want = (word == ValidWord) ? 32'(rec_tvalid[row]) :
            (word == LastWord) ? 32'(rec_tvalid[row] & rec_tlast[row]) :
            rec_tdata[row][32*word+:32] & {32{rec_tvalid[row][word/2]}};
        expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'(word)}, 0, 0);
        expect_reg(0, 6, 0, want, 0);
      end
    end

    // Play it into the next two events
    play_next = 2;
    expect_reg(1, 0, 32'h0002_0002, 0, 0);
    do tick(); while (!s_evt_valid);
    expect_reg(0, 0, 0, 0, 0);
    while (cycle - t0 != Period - 1) tick();
    do tick(); while (!s_evt_valid);
    while (cycle - t0 != Period - 1) tick();
    repeat (3) tick();
    expect_reg(0, 1, 0, 32'h100, 0);
    expect_reg(0, 4, 0, 32'(discarded), 0);

    // Clear, then a read-modify-write with byte strobes
    expect_reg(1, 0, 32'h4, 0, 0);
    do access (0, 1, 0, 4'hF, value, err); while (value != 32'h100);
    expect_reg(1, 5, {18'd0, 6'd5, 2'd0, 6'd3}, 0, 0);
    expect_reg(0, 6, 0, 0, 0);
    expect_reg(1, 5, {18'd0, 6'd63, 2'd0, 6'(MemWords - 1)}, 0, 0);
    access (1, 6, 32'h1122_3344, 4'h5, value, err);
    expect_reg(0, 6, 0, 32'h0022_0044, 0);
    access (1, 6, 32'hAABB_CCDD, 4'hA, value, err);
    expect_reg(0, 6, 0, 32'hAA22_CC44, 0);
    expect_reg(0, 5, 0, {18'd0, 6'd63, 2'd0, 6'(MemWords - 1)}, 0);
    access (1, 2, 32'hAABB_CCDD, 4'h3, value, err);
    expect_reg(0, 2, 0, (32'(recorded_t0) & 32'hFFFF_0000) | 32'h0000_CCDD, 0);
    expect_reg(1, 5, {18'd0, 6'd0, 2'd0, 6'(MemWords)}, 0, 0);
    expect_reg(0, 6, 0, 0, 1);
    expect_reg(0, 7, 0, 0, 1);
    expect_reg(1, 0, 32'h3, 0, 1);
    expect_reg(1, 0, 32'h2, 0, 1);

    // Refusals while armed, then STOP, all before the next start
    while (cycle - t0 != 1) tick();
    expect_reg(1, 0, 32'h1, 0, 0);
    expect_reg(0, 1, 0, 32'h1, 0);
    expect_reg(0, 0, 0, 0, 0);
    expect_reg(1, 5, {18'd0, 6'd63, 2'd0, 6'(MemWords - 1)}, 0, 0);
    expect_reg(1, 6, 32'h0, 0, 1);
    expect_reg(0, 6, 0, 0, 1);
    expect_reg(1, 0, 32'h4, 0, 1);
    expect_reg(1, 0, 32'h0001_0002, 0, 1);
    expect_reg(1, 2, 32'h0, 0, 1);
    expect_reg(1, 0, 32'h8, 0, 0);
    expect_reg(0, 1, 0, 32'h0, 0);
    expect_reg(0, 6, 0, 32'hAA22_CC44, 0);

    // Capture of a start two cycles after its grid point
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h1, 0, 0);
    record_next = 1;
    late_next   = 2;
    do tick(); while (!s_evt_valid);
    while (cycle - t0 != Period - 1) tick();
    do access (0, 1, 0, 4'hF, value, err); while (value != 32'h100);
    for (int row = 0; row < 4; row++) begin
      expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'(ValidWord)}, 0, 0);
      expect_reg(0, 6, 0, 32'(rec_tvalid[row]), 0);
    end

    // Playback into a start three cycles late, stopped in its window
    while (cycle - t0 != 20) tick();
    play_next = 1;
    late_next = 3;
    expect_reg(1, 0, 32'h0004_0002, 0, 0);
    expect_reg(0, 3, 0, 32'd4, 0);
    do tick(); while (!s_evt_valid);
    expect_reg(0, 3, 0, 32'd3, 0);
    expect_reg(1, 0, 32'h8, 0, 0);
    while (cycle - t0 != Period - 1) tick();
    repeat (3) tick();
    expect_reg(0, 1, 0, 32'h100, 0);
    expect_reg(0, 3, 0, 32'd0, 0);
    expect_reg(0, 4, 0, 32'(discarded), 0);

    // Capture on the grid point, then play it into starts at every offset
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h1, 0, 0);
    record_next = 1;
    do tick(); while (!s_evt_valid);
    while (cycle - t0 != Period - 1) tick();
    do access (0, 1, 0, 4'hF, value, err); while (value != 32'h100);
    while (cycle - t0 != 20) tick();
    begin
      longint issued;
      issued = cycle;
      expect_reg(1, 0, 32'h0008_0002, 0, 0);
      if (cycle - issued != 10)
        $fatal(1, "PLAY answered %0d cycles after its strobe", cycle - issued - 1);
    end
    expect_reg(0, 1, 0, 32'h5, 0);
    play_next  = 8;
    late_next  = 3;
    late_queue = '{0, 7, 1, 2, 4, 5, 6};
    repeat (8) begin
      do tick(); while (!s_evt_valid);
    end
    while (cycle - t0 != Period - 1) tick();
    repeat (3) tick();
    expect_reg(0, 1, 0, 32'h100, 0);
    expect_reg(0, 4, 0, 32'(discarded), 0);

    // Datapath reset in the middle of a capture. The rows written before it
    // hold the new event and the later ones the old window.
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h1, 0, 0);
    record_next = 1;
    do tick(); while (!s_evt_valid);
    while (cycle - t0 != 30) tick();
    pulse_reset();
    expect_reg(0, 1, 0, 32'h0, 0);
    expect_reg(0, 2, 0, 32'h0, 0);
    expect_reg(0, 3, 0, 32'h0, 0);
    expect_reg(0, 4, 0, 32'h0, 0);
    expect_reg(0, 5, 0, 32'h0, 0);
    for (int row = 28; row < 36; row++) check_row(row);

    // Datapath reset in the middle of a playback, which leaves the memory as
    // it was, then an id written and a playback armed at once
    while (cycle - t0 != 20) tick();
    play_next = 1;
    expect_reg(1, 0, 32'h0001_0002, 0, 0);
    do tick(); while (!s_evt_valid);
    while (cycle - t0 != 20) tick();
    pulse_reset();
    expect_reg(0, 1, 0, 32'h0, 0);
    expect_reg(0, 4, 0, 32'h0, 0);
    for (int row = 0; row < Period; row += 11) check_row(row);
    recorded_t0 = 32'h00C0_FFEE;
    expect_reg(1, 2, 32'(recorded_t0), 0, 0);
    play_next = 1;
    late_next = 5;
    expect_reg(1, 0, 32'h0001_0002, 0, 0);
    do tick(); while (!s_evt_valid);
    while (cycle - t0 != Period - 1) tick();
    repeat (3) tick();
    expect_reg(0, 1, 0, 32'h100, 0);
    expect_reg(0, 4, 0, 32'(discarded), 0);

    // Software rows 60 to 63 hold a pattern, which a cut capture leaves alone
    while (cycle - t0 != 5) tick();
    for (int row = Period; row < 64; row++) begin
      expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'd0}, 0, 0);
      expect_reg(1, 6, 32'hA5A5_0000 | row, 0, 0);
      expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'(ValidWord)}, 0, 0);
      expect_reg(1, 6, 32'h1, 0, 0);
      expect_reg(0, 6, 0, 32'h1, 0);
    end

    // Capture of a start three cycles late, ended at its row 55 by a start
    // with advance 5. Rows 55 to 59 and 0 to 2 are written empty.
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h1, 0, 0);
    record_next   = 1;
    late_next     = 3;
    advance_queue = '{5};
    do tick(); while (!s_evt_valid);
    begin
      longint captured_t0;
      captured_t0 = t0;
      do tick(); while (!s_evt_valid);
      if (cycle - captured_t0 != 55) $fatal(1, "advanced start at row %0d", cycle - captured_t0);
      wait_done(8 + 6);
      expect_reg(0, 2, 0, 32'(captured_t0), 0);
    end
    for (int row = 0; row < 3; row++) check_row_empty(row);
    for (int row = 3; row < 55; row += 9) check_row(row);
    check_row(54);
    for (int row = 55; row < Period; row++) check_row_empty(row);
    for (int row = Period; row < 64; row++) begin
      expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'd0}, 0, 0);
      expect_reg(0, 6, 0, 32'hA5A5_0000 | row, 0);
      expect_reg(1, 5, {18'd0, 6'(row), 2'd0, 6'(ValidWord)}, 0, 0);
      expect_reg(0, 6, 0, 32'h1, 0);
    end

    // Capture on the grid point, ended at row 59 by advance 1
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h1, 0, 0);
    record_next   = 1;
    advance_queue = '{1};
    do tick(); while (!s_evt_valid);
    do tick(); while (!s_evt_valid);
    wait_done(1 + 6);
    expect_reg(0, 2, 0, 32'(t0 - Period + 1), 0);
    for (int row = 0; row < 59; row += 6) check_row(row);
    check_row(58);
    check_row_empty(59);

    // Stray start during a capture: age 54 plus advance 5 is under the period
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h1, 0, 0);
    record_next = 1;
    do tick(); while (!s_evt_valid);
    stray_age     = 54;
    stray_advance = 5;
    while (cycle - t0 != Period - 1) tick();
    do access (0, 1, 0, 4'hF, value, err); while (value != 32'h100);
    if (strays != 1) $fatal(1, "stray start not sent");
    for (int row = 0; row < Period; row += 5) check_row(row);
    check_row(59);

    // Playback of three events. The third start has advance 4 and comes at
    // row 56 of the second played event, which ends there, so it runs live
    // and one playback stays left.
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h0003_0002, 0, 0);
    play_next     = 3;
    advance_queue = '{0, 4};
    repeat (2) begin
      do tick(); while (!s_evt_valid);
    end
    begin
      longint played_t0;
      played_t0 = t0;
      do tick(); while (!s_evt_valid);
      if (cycle - played_t0 != 56) $fatal(1, "advanced start at row %0d", cycle - played_t0);
    end
    wait_done(6);
    expect_reg(0, 3, 0, 32'd1, 0);
    while (cycle - t0 != Period - 1) tick();
    repeat (3) tick();
    expect_reg(0, 1, 0, 32'h100, 0);
    expect_reg(0, 3, 0, 32'd1, 0);
    expect_reg(0, 4, 0, 32'(discarded), 0);

    // A playback armed again from there plays the next two events whole
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h0002_0002, 0, 0);
    expect_reg(0, 3, 0, 32'd2, 0);
    play_next = 2;
    repeat (2) begin
      do tick(); while (!s_evt_valid);
    end
    while (cycle - t0 != Period - 1) tick();
    repeat (3) tick();
    expect_reg(0, 1, 0, 32'h100, 0);
    expect_reg(0, 3, 0, 32'd0, 0);
    expect_reg(0, 4, 0, 32'(discarded), 0);

    // A single playback ended at its row 59 by advance 1
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h0001_0002, 0, 0);
    play_next     = 1;
    advance_queue = '{1};
    do tick(); while (!s_evt_valid);
    do tick(); while (!s_evt_valid);
    wait_done(6);
    expect_reg(0, 3, 0, 32'd0, 0);
    expect_reg(0, 4, 0, 32'(discarded), 0);

    // Starts with an advance while a capture or a playback is armed are
    // captured and played like any other
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h1, 0, 0);
    record_next  = 1;
    advance_next = 6;
    do tick(); while (!s_evt_valid);
    while (cycle - t0 != Period - 1) tick();
    do access (0, 1, 0, 4'hF, value, err); while (value != 32'h100);
    expect_reg(0, 2, 0, 32'(recorded_t0), 0);
    for (int row = 0; row < Period; row += 7) check_row(row);
    check_row(59);
    while (cycle - t0 != 20) tick();
    expect_reg(1, 0, 32'h0001_0002, 0, 0);
    play_next    = 1;
    advance_next = 2;
    do tick(); while (!s_evt_valid);
    while (cycle - t0 != Period - 1) tick();
    repeat (3) tick();
    expect_reg(0, 1, 0, 32'h100, 0);
    expect_reg(0, 3, 0, 32'd0, 0);
    expect_reg(0, 4, 0, 32'(discarded), 0);

    repeat (5 * Period) tick();
    if (flagged != played_events || played_events == 0)
      $fatal(1, "%0d events left with the playback flag, %0d played", flagged, played_events);
    $display("TEST PASSED %0d checks, %0d played events, %0d cycles", checks, played_events, cycle);
    $finish;
  end
endmodule
`default_nettype wire
