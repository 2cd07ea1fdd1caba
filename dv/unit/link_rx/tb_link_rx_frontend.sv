`default_nettype none
// Receivers behind brm_event_seq, run after the unit cases of tb_link_rx
`include "brm_defs.vh"

module tb_link_rx_frontend (
    input  logic start,
    output logic done
);

  localparam int Seed = 7321;
  localparam int NEvents = 600;
  localparam int FirstT0 = 20;
  localparam int Period = `BRM_EVENT_PERIOD;
  localparam int Watchdog = FirstT0 + (NEvents + 6) * Period;
  localparam int NLinks = 2;
  localparam int VtxLink = 2;
  localparam int LastBeat = `BRM_EVT_WINDOW - 1;
  localparam int HdrLast = `BRM_HDR_WINDOW - 1;
  localparam int CloseAtDeadline = `BRM_T_DEADLINE + 2;

  // Sequencer port cycles, one ahead of the schedule for the registered copies
  localparam int TLink = `BRM_T_FLAGS;
  localparam int TLoad = `BRM_T_LOAD - 1;
  localparam int NCases = 11;
  localparam int NVtxCases = 7;

  // Link 0 is a track link, link 1 a muon link
  localparam int MaxObj[NLinks] = '{`BRM_MAX_OBJ, `BRM_MAX_MU_OBJ};

  typedef int time_queue_t[$];
  typedef logic [63:0] word_queue_t[$];

  typedef struct packed {
    logic        last;
    logic [63:0] data;
  } beat_t;

  typedef struct packed {
    logic [4:0]  pos;
    logic [46:0] data;
  } obj_t;

  typedef struct packed {
    logic [2:0] crc;
    logic [2:0] framing;
    logic [2:0] id;
  } flags_t;

  logic                    clk = 1'b0;
  logic                    rst_n;
  logic                    s_evt_valid;
  logic [      31:0]       s_evt_id;
  logic [       2:0]       s_evt_slot;
  logic [       2:0]       s_evt_offset;
  logic [  NLinks:0][63:0] link_tdata;
  logic [  NLinks:0]       link_tvalid;
  logic [  NLinks:0]       link_tlast;

  logic                    seq_rst_n;
  logic                    rx_start;
  logic [      31:0]       rx_id;
  logic [       2:0]       rx_slot;
  logic                    rx_win_hdr;
  logic                    rx_win_evt;
  logic                    rx_deadline;
  logic [NLinks-1:0]       obj_valid;
  logic [NLinks-1:0][46:0] obj_data;
  logic [NLinks-1:0][ 4:0] obj_pos;
  logic [NLinks-1:0]       eoe;
  logic [NLinks-1:0]       err_crc;
  logic [NLinks-1:0]       err_framing;
  logic [NLinks-1:0]       err_id;
  logic                    vtx_err_crc;
  logic                    vtx_err_framing;
  logic                    vtx_err_id;
  logic [       9:0]       vtx_zpv;
  logic                    vtx_zpv_valid;
  logic                    ev_link_valid;
  logic [      20:0]       ev_link_crc;
  logic [      20:0]       ev_link_framing;
  logic [      20:0]       ev_link_id;
  logic                    rgn_close;
  logic                    rpt_valid;
  logic                    load_start;
  logic [       1:0]       load_slot;
  logic [       9:0]       load_zpv;
  logic                    load_zpv_valid;

  // Reset and strobe copies as the instance places them: every unit registers
  // its own reset, and every receiver its own copy of the strobes
  brm_reset_copy u_seq_reset (
      .clk    (clk),
      .s_rst_n(rst_n),
      .m_rst_n(seq_rst_n)
  );

  brm_event_seq u_event_seq (
      .clk            (clk),
      .rst_n          (seq_rst_n),
      .s_evt_valid    (s_evt_valid),
      .s_evt_id       (s_evt_id),
      .s_evt_slot     (s_evt_slot),
      .s_evt_offset   (s_evt_offset),
      .s_evt_advance  ('0),
      .cfg_epoch      (1'b0),
      .rx_start       (rx_start),
      .rx_id          (rx_id),
      .rx_slot        (rx_slot),
      .rx_win_hdr     (rx_win_hdr),
      .rx_win_evt     (rx_win_evt),
      .rx_deadline    (rx_deadline),
      .rx_err_crc     ({18'd0, err_crc}),
      .rx_err_framing ({18'd0, err_framing}),
      .rx_err_id      ({18'd0, err_id}),
      .vtx_err_crc    (vtx_err_crc),
      .vtx_err_framing(vtx_err_framing),
      .vtx_err_id     (vtx_err_id),
      .vtx_zpv        (vtx_zpv),
      .vtx_zpv_valid  (vtx_zpv_valid),
      .ev_event       (),
      .ev_link_valid  (ev_link_valid),
      .ev_link_crc    (ev_link_crc),
      .ev_link_framing(ev_link_framing),
      .ev_link_id     (ev_link_id),
      .rgn_close      (rgn_close),
      .rpt_valid      (rpt_valid),
      .rpt_overrun    (18'd0),
      .rpt_truncated  (1'b0),
      .ev_overrun     (),
      .load_start     (load_start),
      .load_slot      (load_slot),
      .load_pop       (),
      .load_ctx       (),
      .load_epoch     (),
      .load_zpv       (load_zpv),
      .load_zpv_valid (load_zpv_valid),
      .out_start      (),
      .out_id         (),
      .out_flags      (),
      .ev_flagged     ()
  );

  for (genvar link = 0; link < NLinks; link++) begin : g_link
    logic       link_rst_n;
    logic [3:0] strobes;

    brm_reset_copy u_reset (
        .clk    (clk),
        .s_rst_n(rst_n),
        .m_rst_n(link_rst_n)
    );

    brm_strobe_copy #(
        .WIDTH(4)
    ) u_strobes (
        .clk   (clk),
        .rst_n (link_rst_n),
        .s_data({rx_start, rx_win_hdr, rx_win_evt, rx_deadline}),
        .m_data(strobes)
    );

    brm_link_rx #(
        .MAX_OBJ(MaxObj[link])
    ) u_link_rx (
        .clk          (clk),
        .rst_n        (link_rst_n),
        .s_axis_tdata (link_tdata[link]),
        .s_axis_tvalid(link_tvalid[link]),
        .s_axis_tlast (link_tlast[link]),
        .rx_start     (strobes[3]),
        .rx_id        (rx_id),
        .rx_slot      (rx_slot),
        .rx_win_hdr   (strobes[2]),
        .rx_win_evt   (strobes[1]),
        .rx_deadline  (strobes[0]),
        .m_obj_valid  (obj_valid[link]),
        .m_obj_data   (obj_data[link]),
        .m_obj_pos    (obj_pos[link]),
        .m_eoe        (eoe[link]),
        .m_err_crc    (err_crc[link]),
        .m_err_framing(err_framing[link]),
        .m_err_id     (err_id[link])
    );
  end

  logic       vtx_rst_n;
  logic [2:0] vtx_strobes;

  brm_reset_copy u_vtx_reset (
      .clk    (clk),
      .s_rst_n(rst_n),
      .m_rst_n(vtx_rst_n)
  );

  brm_strobe_copy #(
      .WIDTH(3)
  ) u_vtx_strobes (
      .clk   (clk),
      .rst_n (vtx_rst_n),
      .s_data({rx_start, rx_win_evt, rx_deadline}),
      .m_data(vtx_strobes)
  );

  brm_vtx_rx u_vtx_rx (
      .clk          (clk),
      .rst_n        (vtx_rst_n),
      .s_axis_tdata (link_tdata[VtxLink]),
      .s_axis_tvalid(link_tvalid[VtxLink]),
      .s_axis_tlast (link_tlast[VtxLink]),
      .rx_start     (vtx_strobes[2]),
      .rx_id        (rx_id),
      .rx_win_evt   (vtx_strobes[1]),
      .rx_deadline  (vtx_strobes[0]),
      .m_err_crc    (vtx_err_crc),
      .m_err_framing(vtx_err_framing),
      .m_err_id     (vtx_err_id),
      .m_zpv        (vtx_zpv),
      .m_zpv_valid  (vtx_zpv_valid)
  );

  always #5 if (start) clk = ~clk;

  // The regionizer's report strobe is its own copy of the close
  logic report_rst_n;

  brm_reset_copy u_report_reset (
      .clk    (clk),
      .s_rst_n(rst_n),
      .m_rst_n(report_rst_n)
  );

  brm_strobe_copy #(
      .WIDTH(1)
  ) u_report (
      .clk   (clk),
      .rst_n (report_rst_n),
      .s_data(rgn_close),
      .m_data(rpt_valid)
  );

  // Reference CRCs, one bit at a time
  function automatic logic [31:0] crc32_step(logic [31:0] crc, logic [63:0] word);
    for (int i = 63; i >= 0; i--)
    crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ word[i]) ? `BRM_CRC32_POLY : 32'd0);
    return crc;
  endfunction

  function automatic logic [7:0] crc8(logic [55:0] word);
    logic [7:0] crc = `BRM_CRC8_INIT;
    for (int i = 55; i >= 0; i--)
    crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ word[i]) ? `BRM_CRC8_POLY : 8'd0);
    return crc;
  endfunction

  // Stimulus and expectations, keyed by cycle x 4 + link
  beat_t         beats             [int];
  obj_t          exp_obj           [int];
  bit            exp_eoe           [int];
  flags_t        exp_flags         [int];
  logic   [10:0] exp_zpv           [int];
  int            cycle_count = 0;
  int            n_objects = 0;
  int            n_closes = 0;
  int            n_flag_checks = 0;
  int            case_count        [   NCases];
  int            vtx_case_count    [NVtxCases];

  function automatic int key(int cycle, int link);
    return cycle * 4 + link;
  endfunction

  // Beat times from first, count beats, spread by random gaps up to last
  function automatic void place(int first, int count, int last, ref time_queue_t times);
    int slack = last - (first + count - 1);
    int t = first;
    times.delete();
    for (int i = 0; i < count; i++) begin
      if (i != 0) begin
        int gap = 0;
        if (slack > 0 && ($urandom % 4) == 0) gap = 1 + int'($urandom % ((slack > 2) ? 2 : slack));
        slack -= gap;
        t += 1 + gap;
      end
      times.push_back(t);
    end
  endfunction

  function automatic logic [63:0] object_word();
    return {17'd0, 47'($urandom) ^ (47'($urandom) << 32)};
  endfunction

  function automatic logic [63:0] header_word(logic [31:0] id, logic [2:0] slot);
    logic [63:0] w = '0;
    w[`BRM_HDR_MARK] = `BRM_HDR_MARKER;
    w[`BRM_HDR_SLOT] = slot;
    w[`BRM_HDR_ID]   = id;
    return w;
  endfunction

  // One object link packet of event t0 in case kind. Returns the flags.
  function automatic logic [2:0] make_link(int link, int t0, int offset, logic [31:0] id,
                                           logic [2:0] slot, int kind);
    time_queue_t        times;
    word_queue_t        words;
    int                 max_obj = MaxObj[link];
    int                 header_time = offset + int'($urandom % (HdrLast - offset + 1));
    int                 n_obj = int'($urandom % (max_obj + 1));
    logic        [31:0] crc = `BRM_CRC32_INIT;
    logic        [63:0] trailer = '0;
    logic        [ 2:0] flags = '0;  // crc, framing, id
    int                 close_time = CloseAtDeadline;
    int                 forward = 0;
    logic        [63:0] hdr = header_word(id, slot);

    case (kind)
      2: begin
        if ($urandom % 2) hdr[`BRM_HDR_ID] = id ^ (32'd1 << ($urandom % 32));
        else hdr[`BRM_HDR_SLOT] = slot + 3'd1 + 3'($urandom % 5);
        flags[2] = 1'b1;
      end
      3: n_obj = max_obj + 1 + int'($urandom % 2);
      5: begin
        n_obj    = int'($urandom % (max_obj + 1));
        header_time = HdrLast + 1 + int'($urandom % (LastBeat - HdrLast - n_obj - 1));
      end
      default: ;
    endcase

    words.push_back(hdr);
    for (int i = 0; i < n_obj; i++) words.push_back(object_word());
    foreach (words[i]) crc = crc32_step(crc, words[i]);
    trailer[`BRM_TRL_MARK] = `BRM_TRL_MARKER;
    trailer[`BRM_TRL_CRC]  = crc;

    case (kind)
      // Good packet, CRC error, id error, too many objects, late header
      0, 1, 2, 3, 5, 7: begin
        if (kind == 1) trailer[`BRM_TRL_CRC] = crc ^ (32'd1 << ($urandom % 32));
        words.push_back(trailer);
        place(header_time, words.size(), LastBeat - ((kind == 7) ? 1 : 0), times);
        close_time = times[times.size()-1] + 2;
        if (kind == 1) flags[0] = 1'b1;
        if (kind == 3 || kind == 5 || kind == 7) flags[1] = 1'b1;
        forward = (kind == 5) ? 0 : ((n_obj > max_obj) ? max_obj : n_obj);
        if (kind == 7) begin
          words.push_back(object_word());
          times.push_back(times[times.size()-1] + 1 + int'($urandom % 3));
        end
      end
      // No trailer
      4: begin
        place(header_time, words.size(), LastBeat, times);
        flags[1] = 1'b1;
        forward  = n_obj;
      end
      // No header
      6: begin
        words.pop_front();
        words.push_back(trailer);
        place(offset, words.size(), LastBeat, times);
        flags[1] = 1'b1;
      end
      // Trailer after the event window
      8: begin
        int tail = LastBeat + 1 + int'($urandom % 3);
        place(header_time, words.size(), tail - 1, times);
        words.push_back(trailer);
        times.push_back(tail);
        flags[1] = 1'b1;
        forward  = n_obj;
      end
      // Nothing sent
      9: begin
        words.delete();
        flags[1] = 1'b1;
      end
      // Header with TLAST
      default: begin
        words.delete();
        words.push_back(hdr);
        times.push_back(header_time);
        close_time = header_time + 2;
        flags[1]   = 1'b1;
      end
    endcase

    foreach (words[i]) begin
      beat_t b;
      b.data = words[i];
      b.last = (kind == 10 && i == 0) || (words[i] == trailer && i == words.size() - 1) ||
               (kind == 7 && i == words.size() - 2) || (kind == 8 && i == words.size() - 1);
      beats[key(t0+times[i], link)] = b;
    end
    for (int i = 0; i < forward; i++) begin
      obj_t o;
      o.pos = 5'(i);
      o.data = words[i+1][46:0];
      exp_obj[key(t0+times[i+1]+2, link)] = o;
    end
    exp_eoe[key(t0+close_time, link)] = 1'b1;
    return flags;
  endfunction

  // Vertex word of event t0 in case kind. Returns the flags.
  function automatic logic [2:0] make_vertex(int t0, int offset, logic [31:0] id, int kind);
    logic  [63:0] w = '0;
    logic  [ 2:0] flags = '0;
    int           t = offset + int'($urandom % (LastBeat - offset));
    beat_t        b;
    w[`BRM_VTX_Z0]    = 10'($urandom);
    w[`BRM_VTX_VALID] = 1'($urandom);
    w[`BRM_VTX_ID]    = id[7:0];
    if (kind == 2) w[`BRM_VTX_ID] = id[7:0] ^ 8'(1 << ($urandom % 8));
    w[`BRM_VTX_CRC] = crc8(w[`BRM_VTX_CRC_COVER]);
    if (kind == 1) w[`BRM_VTX_CRC] = w[`BRM_VTX_CRC] ^ 8'(1 << ($urandom % 8));
    b.data = w;
    b.last = kind != 3;
    if (kind == 6) t = LastBeat + 1 + int'($urandom % 3);
    if (kind != 4) beats[key(t0+t, VtxLink)] = b;
    if (kind == 5) beats[key(t0+t+1, VtxLink)] = b;
    case (kind)
      1: flags[0] = 1'b1;
      2: flags[2] = 1'b1;
      3, 4, 5, 6: flags[1] = 1'b1;
      default: ;
    endcase
    exp_zpv[t0+TLoad] = {(kind == 0 || kind == 5) && w[`BRM_VTX_VALID], w[`BRM_VTX_Z0]};
    return flags;
  endfunction

  // Events on the grid, one start each with the offset of its earliest beat
  bit          reset_low    [int];
  int          reset_window [int];
  int          n_resets = 0;
  logic [31:0] evt_id       [int];
  logic [ 2:0] evt_slot     [int];
  int          evt_offset   [int];

  task automatic build_events();
    for (int e = 0; e < NEvents; e++) begin
      int            t0 = FirstT0 + e * Period;
      int            offset = int'($urandom % 8);
      logic   [31:0] id = $urandom;
      logic   [ 2:0] slot = 3'($urandom % 6);
      flags_t        f;
      evt_id[t0+offset]     = id;
      evt_slot[t0+offset]   = slot;
      evt_offset[t0+offset] = offset;
      for (int link = 0; link < NLinks; link++) begin
        int kind = (($urandom % 3) == 0) ? 0 : int'($urandom % NCases);
        logic [2:0] link_flags = make_link(link, t0, offset, id, slot, kind);
        case_count[kind]++;
        f.crc[link]     = link_flags[0];
        f.framing[link] = link_flags[1];
        f.id[link]      = link_flags[2];
      end
      begin
        int kind = (($urandom % 2) == 0) ? 0 : int'($urandom % NVtxCases);
        logic [2:0] vertex_flags = make_vertex(t0, offset, id, kind);
        vtx_case_count[kind]++;
        f.crc[2]     = vertex_flags[0];
        f.framing[2] = vertex_flags[1];
        f.id[2]      = vertex_flags[2];
      end
      exp_flags[t0+TLink] = f;

      // Reset inside the window of every 50th event
      if (e % 50 == 25) begin
        int reset_cycle = t0 + offset + 1 + int'($urandom % (LastBeat - offset));
        int reset_len = 1 + int'($urandom % 3);
        for (int c = reset_cycle; c < reset_cycle + reset_len; c++) reset_low[c] = 1'b1;
        reset_window[reset_cycle+2] = t0 + Period;
        n_resets++;
      end
    end

    // The units follow rst_n a cycle late, so outputs from the second reset
    // cycle on are lost until the next event
    foreach (reset_window[first]) begin
      for (int c = first; c < reset_window[first]; c++) begin
        for (int link = 0; link < NLinks; link++) begin
          exp_obj.delete(key(c, link));
          exp_eoe.delete(key(c, link));
        end
        exp_flags.delete(c);
        exp_zpv.delete(c);
      end
    end
  endtask

  task automatic fail(string what, string detail);
    $display("FAIL cycle %0d: %s: %s", cycle_count, what, detail);
    $fatal(1, "tb_link_rx_frontend mismatch");
  endtask

  task automatic check_cycle(int n);
    for (int link = 0; link < NLinks; link++) begin
      int k = key(n, link);
      if (obj_valid[link] !== exp_obj.exists(k))
        fail("m_obj_valid", $sformatf("link %0d expected %0b", link, exp_obj.exists(k)));
      if (exp_obj.exists(k)) begin
        if (obj_pos[link] !== exp_obj[k].pos || obj_data[link] !== exp_obj[k].data)
          fail("object", $sformatf(
               "link %0d expected pos %0d data %012x, observed %0d %012x",
               link,
               exp_obj[k].pos,
               exp_obj[k].data,
               obj_pos[link],
               obj_data[link]
               ));
        n_objects++;
      end
      if (eoe[link] !== exp_eoe.exists(k))
        fail("m_eoe", $sformatf("link %0d expected %0b", link, exp_eoe.exists(k)));
      if (eoe[link]) n_closes++;
    end

    if (ev_link_valid !== exp_flags.exists(n)) fail("ev_link_valid", "");
    if (exp_flags.exists(n)) begin
      flags_t f = exp_flags[n];
      if (ev_link_crc !== {f.crc[2], 18'd0, f.crc[1:0]} ||
          ev_link_framing !== {f.framing[2], 18'd0, f.framing[1:0]} ||
          ev_link_id !== {f.id[2], 18'd0, f.id[1:0]})
        fail("flags", $sformatf(
             "T0 %0d expected crc %03b framing %03b id %03b (vertex, 1, 0), observed %0b%02b %0b%02b %0b%02b",
             n - TLink,
             f.crc,
             f.framing,
             f.id,
             ev_link_crc[20],
             ev_link_crc[1:0],
             ev_link_framing[20],
             ev_link_framing[1:0],
             ev_link_id[20],
             ev_link_id[1:0]
             ));
      n_flag_checks++;
    end

    if (load_start && load_slot == 2'd0) begin
      if (!exp_zpv.exists(n)) fail("load_start", "unexpected");
      if (load_zpv_valid !== exp_zpv[n][10] || (load_zpv_valid && load_zpv !== exp_zpv[n][9:0]))
        fail("vertex", $sformatf(
             "expected %0b/%03x, observed %0b/%03x",
             exp_zpv[n][10],
             exp_zpv[n][9:0],
             load_zpv_valid,
             load_zpv
             ));
    end
  endtask

  // Each half is its own draw, because Verilator makes one 64-bit call of
  // {$urandom, $urandom}.
  function automatic logic [63:0] random_word();
    logic [31:0] high;
    logic [31:0] low;
    high = $urandom;
    low  = $urandom;
    return {high, low};
  endfunction

  task automatic drive_cycle(int n);
    rst_n        <= n >= 4 && !reset_low.exists(n);
    s_evt_valid  <= evt_id.exists(n);
    s_evt_id     <= evt_id.exists(n) ? evt_id[n] : $urandom;
    s_evt_slot   <= evt_slot.exists(n) ? evt_slot[n] : 3'($urandom);
    s_evt_offset <= evt_offset.exists(n) ? 3'(evt_offset[n]) : 3'($urandom);
    for (int link = 0; link <= NLinks; link++) begin
      int k = key(n, link);
      link_tvalid[link] <= beats.exists(k);
      link_tdata[link]  <= beats.exists(k) ? beats[k].data : random_word();
      link_tlast[link]  <= beats.exists(k) ? beats[k].last : 1'($urandom);
    end
  endtask

  initial begin
    done = 1'b0;
    wait (start);

    // Checkers off until the reset copies have seen the reset
    $assertoff;
    fork
      begin
        repeat (3) @(posedge clk);
        $asserton;
      end
    join_none
    void'($urandom(Seed));
    build_events();
    drive_cycle(0);
    while (cycle_count < Watchdog) begin
      @(posedge clk);
      // Outputs hold their random initial state until the reset has passed
      // the reset copies
      if (cycle_count > 1) check_cycle(cycle_count);
      cycle_count++;
      drive_cycle(cycle_count);
    end
    if (n_flag_checks != NEvents - n_resets)
      $fatal(1, "tb_link_rx_frontend: %0d flag checks, expected %0d", n_flag_checks, NEvents - n_resets);
    $display(
        "front end passed %0d events, %0d objects, %0d closes, %0d error packets, %0d error vertex words, %0d resets",
        NEvents, n_objects, n_closes, 2 * NEvents - case_count[0], NEvents - vtx_case_count[0],
        n_resets);
    done = 1'b1;
  end

endmodule
`default_nettype wire
