`default_nettype none
`timescale 1ns / 1ps
// Constrained-random testbench for one brm_instance
module tb_instance;
  import brm_tb_pkg::*;

  // Clock, 400 MHz
  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  logic                       rst_n;
  logic                       cfg_rst_n;
  logic                       presetn;
  logic                       s_evt_valid;
  logic [      `BRM_ID_W-1:0] s_evt_id;
  logic [    `BRM_SLOT_W-1:0] s_evt_slot;
  logic [  `BRM_OFFSET_W-1:0] s_evt_offset;
  logic [   NObjLinks*64-1:0] s_axis_obj_tdata;
  logic [      NObjLinks-1:0] s_axis_obj_tvalid;
  logic [      NObjLinks-1:0] s_axis_obj_tlast;
  logic [               63:0] s_axis_vtx_tdata;
  logic                       s_axis_vtx_tvalid;
  logic                       s_axis_vtx_tlast;
  wire  [    NStreams*64-1:0] m_axis_cand_tdata;
  wire  [       NStreams-1:0] m_axis_cand_tvalid;
  wire  [       NStreams-1:0] m_axis_cand_tlast;
  wire  [    NStreams*48-1:0] m_axis_cand_tuser;
  logic                       s_reg_wr;
  logic                       s_reg_rd;
  logic [`BRM_REG_ADDR_W-1:0] s_reg_addr;
  logic [               31:0] s_reg_wdata;
  logic [                3:0] s_reg_strb;
  wire  [               31:0] m_reg_rdata;
  wire                        m_reg_ready;
  wire                        m_reg_error;
  logic                       cfg_commit_req;
  wire                        m_commit_ack;
  logic                       cnt_clear;
  wire                        m_flagged_event;

  brm_instance u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_rst_n         (cfg_rst_n),
      .presetn           (presetn),
      .s_evt_valid       (s_evt_valid),
      .s_evt_id          (s_evt_id),
      .s_evt_slot        (s_evt_slot),
      .s_evt_offset      (s_evt_offset),
      .s_evt_advance     ('0),
      .s_axis_obj_tdata  (s_axis_obj_tdata),
      .s_axis_obj_tvalid (s_axis_obj_tvalid),
      .s_axis_obj_tlast  (s_axis_obj_tlast),
      .s_axis_vtx_tdata  (s_axis_vtx_tdata),
      .s_axis_vtx_tvalid (s_axis_vtx_tvalid),
      .s_axis_vtx_tlast  (s_axis_vtx_tlast),
      .m_axis_cand_tdata (m_axis_cand_tdata),
      .m_axis_cand_tvalid(m_axis_cand_tvalid),
      .m_axis_cand_tlast (m_axis_cand_tlast),
      .m_axis_cand_tuser (m_axis_cand_tuser),
      .s_reg_wr          (s_reg_wr),
      .s_reg_rd          (s_reg_rd),
      .s_reg_addr        (s_reg_addr),
      .s_reg_wdata       (s_reg_wdata),
      .s_reg_strb        (s_reg_strb),
      .m_reg_rdata       (m_reg_rdata),
      .m_reg_ready       (m_reg_ready),
      .m_reg_error       (m_reg_error),
      .cfg_commit_req    (cfg_commit_req),
      .m_commit_ack      (m_commit_ack),
      .cnt_clear         (cnt_clear),
      .m_flagged_event   (m_flagged_event)
  );

  localparam bit [11:0] SpyAddr = 12'hC14;
  localparam bit [31:0] SpyAddrMask = 32'h0000_3F3F;

  // Test state
  string                 test;
  int                    seed;
  int                    n_events;
  int                    pileup;
  bit                    full;
  int                    skew;
  string                 dump_dir;
  longint                cycle;
  longint                max_cycles;
  brm_generator          gen;
  brm_link_driver        drv;
  brm_scoreboard         sb;

  // Inputs staged by the test for the next cycle
  bit                    stage_rst_n;
  bit                    stage_presetn;
  bit                    stage_cfg_rst_n;
  bit                    stage_commit;
  bit                    stage_wr;
  bit                    stage_rd;
  bit             [11:0] stage_addr;
  bit             [31:0] stage_wdata;
  bit             [ 3:0] stage_strb;
  bit                    stage_cnt_clear;

  // Reset at the ports one and two cycles back. The instance is in reset in
  // the cycle after its rst_n port is low.
  bit                    rst_n_last;
  bit                    rst_n_last2;

  // Observed
  bit             [31:0] rdata;
  bit                    reg_ready;
  bit                    reg_error;
  bit                    req_prev;
  int                    commit_phase;
  int                    commits_done;
  int                    flagged_pulses;
  int                    reg_checks;
  int                    starts_in_reset;

  // Traffic
  int                    traffic_left;
  longint                traffic_t0;
  string                 traffic_mode;
  string                 error_kinds     [$];
  int                    error_index;
  int                    dump_fd;
  bit                    keep_traffic;

  function automatic brm_event next_event(longint t0);
    brm_event ev;
    case (traffic_mode)
      "one_region": ev = gen.one_region(t0, $urandom_range(NRegions - 1, 0));
      "accuracy": ev = gen.accuracy(t0);
      "muon": ev = gen.muon(t0, $urandom_range(NRegions - 1, 0));
      "errors": begin
        ev = gen.physics(t0);
        if (ev.seq % 2 == 1) begin
          gen.inject(ev, error_kinds[error_index%error_kinds.size()]);
          error_index++;
        end
      end
      default: ev = gen.physics(t0);
    endcase
    return ev;
  endfunction

  // One clock cycle: inputs are applied at the falling edge, outputs sampled just after
  task automatic tick();
    bit rst_fall;
    @(negedge clk);
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles in test %s", cycle, test);

    // Resets
    rst_n_last2 = rst_n_last;
    rst_n_last = rst_n;
    rst_fall = rst_n && !stage_rst_n;
    if (presetn && !stage_presetn) sb.on_presetn();
    if (cfg_rst_n && !stage_cfg_rst_n) sb.cfg_reset();
    sb.presetn_low = !stage_presetn;
    rst_n = stage_rst_n;
    sb.on_datapath_reset(!rst_n, cycle + 1);
    presetn   = stage_presetn;
    cfg_rst_n = stage_cfg_rst_n;

    // Configuration bus
    if (stage_commit && !cfg_commit_req) begin
      sb.on_commit_req(cycle);
      commit_phase = 1;
    end
    req_prev = cfg_commit_req;
    cfg_commit_req = stage_commit;
    s_reg_wr = stage_wr;
    s_reg_rd = stage_rd;
    s_reg_addr = stage_addr;
    s_reg_wdata = stage_wdata;
    s_reg_strb = stage_strb;
    cnt_clear = stage_cnt_clear;
    if (stage_wr) sb.on_write(stage_addr, stage_wdata, stage_strb);
    stage_wr = 0;
    stage_rd = 0;
    stage_cnt_clear = 0;
    stage_addr = 12'($urandom);
    stage_wdata = $urandom;
    stage_strb = 4'($urandom);

    // Link traffic
    if ((stage_rst_n || keep_traffic) && traffic_left > 0 && cycle + 10 >= traffic_t0) begin
      begin
        brm_event ev;
        ev = next_event(traffic_t0);
        if (dump_fd != 0) ev.dump(dump_fd);
        drv.add(ev);
      end
      traffic_t0 += EventPeriod;
      traffic_left--;
    end
    drv.drive(cycle);
    s_axis_obj_tdata = drv.obj_tdata;
    s_axis_obj_tvalid = drv.obj_tvalid;
    s_axis_obj_tlast = drv.obj_tlast;
    s_axis_vtx_tdata = drv.vtx_tdata;
    s_axis_vtx_tvalid = drv.vtx_tvalid;
    s_axis_vtx_tlast = drv.vtx_tlast;
    s_evt_valid = drv.evt_valid;
    s_evt_id = drv.evt_id;
    s_evt_slot = drv.evt_slot;
    s_evt_offset = drv.evt_offset;

    // Outputs of this cycle
    #0.1;
    if (presetn && m_commit_ack === 1'b1 && !cfg_commit_req && !req_prev)
      $fatal(1, "m_commit_ack high at cycle %0d with cfg_commit_req low", cycle);
    if (commit_phase == 1 && m_commit_ack === 1'b1) begin
      sb.on_commit_ack(cycle);
      commit_phase = 2;
      commits_done++;
    end
    rdata = m_reg_rdata;
    reg_ready = m_reg_ready === 1'b1;
    reg_error = m_reg_error === 1'b1;

    // A start in a cycle that the instance spends in reset, or in the cycle
    // before it, leaves nothing
    if (drv.started != null) begin
      if (rst_n && rst_n_last) sb.on_start(drv.started, cycle);
      else starts_in_reset++;
    end

    // The outputs are known from the third cycle, once the reset of power-up
    // has reached every unit
    if (cycle >= 3) begin
      sb.sample(cycle, m_axis_cand_tdata, m_axis_cand_tvalid, m_axis_cand_tlast, m_axis_cand_tuser,
                rst_n_last2);
      if (!rst_n_last2 && m_flagged_event !== 1'b0)
        $fatal(1, "m_flagged_event %b at cycle %0d, instance in reset in the cycle before",
               m_flagged_event, cycle);
      if (m_flagged_event === 1'b1) flagged_pulses++;
    end

    // Nothing sent from the cycle rst_n falls is kept, and the events in
    // flight end once the instance is in reset, after this cycle's beats
    if (rst_fall && !keep_traffic) drv.flush();
    if (!rst_n_last && rst_n_last2) begin
      sb.on_rst();
      flagged_pulses = 0;
    end
  endtask

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  // Register bus
  task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    stage_wr = 1;
    stage_addr = addr;
    stage_wdata = data;
    stage_strb = strb;
    tick();
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    stage_rd   = 1;
    stage_addr = addr;
    tick();
    tick();
    data = rdata;
  endtask

  task automatic commit();
    int waited;
    stage_commit = 1;
    tick();
    waited = 0;
    while (commit_phase != 2) begin
      tick();
      waited++;
      if (waited > 4 * `BRM_COMMIT_DRAIN)
        $fatal(1, "no m_commit_ack %0d cycles after the request", waited);
    end
    stage_commit = 0;
    tick();
    waited = 0;
    while (m_commit_ack !== 1'b0) begin
      tick();
      waited++;
      if (waited > 8)
        $fatal(1, "m_commit_ack still high %0d cycles after the request dropped", waited);
    end
    commit_phase = 0;
  endtask

  // The answer must come in the cycle after the strobe, without an error
  task automatic check_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    reg_read(addr, value);
    if (!reg_ready || reg_error)
      $fatal(1, "register %s at %03h: m_reg_ready %0b m_reg_error %0b in the cycle after the read",
             what, addr, reg_ready, reg_error);
    if ((value & mask) != (expected & mask))
      $fatal(
          1,
          "register %s at %03h: expected %08h observed %08h (mask %08h)",
          what,
          addr,
          expected,
          value,
          mask
      );
    reg_checks++;
  endtask

  // Random configuration write, full or partial strobes
  task automatic random_cfg_write();
    bit [11:0] addr;
    bit [31:0] data;
    case ($urandom_range(8, 0))
      0: begin  // LINK_CONE
        addr = 12'h100;
        data = $urandom_range(4000, 0);
      end
      1: begin  // MUON_CONE
        addr = 12'h104;
        data = $urandom_range(8000, 0);
      end
      2: begin  // EP_WINDOW
        addr = 12'h108;
        data = {16'($urandom), 8'($urandom_range(64, 16)), 8'($urandom_range(31, 0))};
      end
      3: begin  // DZ_CUT
        addr = 12'(12'h110 + 4 * $urandom_range(`BRM_N_DZ - 1, 0));
        data = $urandom_range(40, 0) | ($urandom & 32'hFFFF_FC00);
      end
      4: begin  // PU_R0
        addr = 12'h120;
        data = $urandom_range(9000, 1000);
      end
      5: begin  // PU_RMIN
        addr = 12'h124;
        data = $urandom_range(40, 0);
      end
      6: begin  // PU_ALPHA0
        addr = 12'(12'h130 + 4 * $urandom_range(NBands - 1, 0));
        data = 32'($urandom_range(120000, 0)) - 32'd100000;
      end
      7: begin  // PU_WEIGHT
        addr = 12'(12'h200 + 4 * $urandom_range(3 * `BRM_PU_WT_N - 1, 0));
        data = $urandom_range(40000, 0);
      end
      default: begin  // RES_THR
        addr = 12'(12'h140 + 4 * $urandom_range(NRes - 1, 0));
        data = $urandom_range(300, 0) | ($urandom & 32'hFFFF_C000);
      end
    endcase
    reg_write(addr, data, ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF);
    check_reg(addr, sb.shadow.read(addr), brm_cfg::field_mask(addr), "shadow read-back");
  endtask

  task automatic start_traffic(int n, string mode, longint t0);
    traffic_left = n;
    traffic_mode = mode;
    traffic_t0   = t0;
  endtask

  task automatic wait_traffic();
    while (traffic_left > 0) tick();
  endtask

  task automatic drain();
    int waited;
    wait_traffic();
    waited = 0;
    while (!(sb.idle() && drv.idle())) begin
      tick();
      waited++;
      if (waited > 4 * TOutLast) $fatal(1, "drain: events still pending after %0d cycles", waited);
    end
    ticks(20);
  endtask

  // Counters against the model
  task automatic check_counters();
    check_reg(12'h800, sb.counter_value(12'h800), 32'hFFFF_FFFF, "EVENTS");
    check_reg(12'h804, sb.counter_value(12'h804), 32'hFFFF_FFFF, "FLAGGED");
    check_reg(12'h808, sb.counter_value(12'h808), 32'hFFFF_FFFF, "OVERRUNS");
    for (int k = 0; k < NLinks; k++) begin
      for (int e = 0; e < 3; e++) begin
        check_reg(12'(12'h900 + 4 * (3 * k + e)), sb.counter_value(12'(12'h900 + 4 * (3 * k + e))),
                  32'hFFFF_FFFF, $sformatf("LINK_ERR link %0d kind %0d", k, e));
      end
    end
    for (int r = 0; r < NRegions; r++) begin
      for (int t = 0; t < 3; t++) begin
        check_reg(12'(12'hA00 + 4 * (3 * r + t)), sb.counter_value(12'(12'hA00 + 4 * (3 * r + t))),
                  32'hFFFF_FFFF, $sformatf("TRUNC region %0d type %0d", r, t));
      end
    end
    if (flagged_pulses != sb.cnt_flagged)
      $fatal(1, "m_flagged_event pulsed %0d times, expected %0d", flagged_pulses, sb.cnt_flagged);

    // Clear and read back zero
    stage_cnt_clear = 1;
    tick();
    ticks(2);
    sb.clear_counters();
    flagged_pulses = 0;
    check_reg(12'h800, 0, 32'hFFFF_FFFF, "EVENTS after clear");
    check_reg(12'hA00, 0, 32'hFFFF_FFFF, "TRUNC after clear");
  endtask

  // The bound checkers stay off until the resets have reached every unit,
  // because each unit registers its own copy of rst_n and so starts from a
  // random reset level and state before the first edge
  task automatic power_on();
    $assertoff;
    stage_rst_n = 0;
    stage_presetn = 0;
    stage_cfg_rst_n = 0;
    ticks(10);
    $asserton;
    stage_rst_n = 1;
    stage_presetn = 1;
    stage_cfg_rst_n = 1;
    ticks(10);
  endtask

  // Directed events
  function automatic brm_event corner_event(longint t0, int variant);
    brm_event ev;
    int pt;
    int phis[$] = '{-720, 719};
    int etas[$] = '{-185, -184, 183, 184};
    gen.physics_event();
    for (int t = 0; t < 3; t++) gen.objs[t].delete();
    gen.zpv = 0;
    pt = 3000;

    // Four-region corners at the phi wrap, with aliases of the wrap outside -720 to 719
    foreach (phis[i]) begin
      foreach (etas[j]) begin
        gen.add(KindTrk, pt, etas[j], phis[i], 0, 1'($urandom), 0);
        pt++;
        if (variant != 1) gen.add(KindClu, 20, etas[j], phis[i], 0, 0, 1);
        if (variant != 2) gen.add(KindMu, 200, etas[j], phis[i], 0, 0, 0);
      end
    end
    gen.add_raw(KindTrk, 2500, -184, 720, 0);
    gen.add_raw(KindTrk, 2501, 183, 1023, 0);
    gen.add_raw(KindTrk, 2502, -185, -1024, 0);
    gen.add_raw(KindClu, 2503, 500, 721, 1);
    ev = gen.directed(t0, "corner_wrap");
    for (int i = 3000; i < pt; i++) ev.unique_pts.push_back(i);
    for (int i = 2500; i < 2504; i++) ev.unique_pts.push_back(i);
    return ev;
  endfunction

  // One phi value on a boundary, every eta boundary, tracks or photons
  function automatic brm_event boundary_event(longint t0, int q, int kind);
    brm_event ev;
    int etas[$] = '{
        -1023,
        -242,
        -241,
        -185,
        -184,
        -128,
        -127,
        0,
        126,
        127,
        183,
        184,
        240,
        241,
        1023
    };
    gen.physics_event();
    for (int t = 0; t < 3; t++) gen.objs[t].delete();
    gen.zpv = 0;
    foreach (etas[i])
    gen.add(kind, 4000 + 16 * i + kind, etas[i], pmod(q, PhiPeriod) - PhiHalf, 0, 0, 1);
    ev = gen.directed(t0, (kind == KindTrk) ? "boundary_tracks" : "boundary_photons");
    foreach (etas[i]) ev.unique_pts.push_back(4000 + 16 * i + kind);
    return ev;
  endfunction

  // Sixteen core tracks and a jet in the halo of the same region
  function automatic brm_event halo_event(longint t0, int region);
    brm_event ev;
    int sector;
    int band;
    int eta_mid;
    sector = region / 3;
    band = region % 3;
    eta_mid = (band == 0) ? -600 : (band == 1) ? 0 : 600;
    gen.physics_event();
    for (int t = 0; t < 3; t++) gen.objs[t].delete();
    gen.zpv = 0;
    for (int i = 0; i < RegionBeats; i++)
    gen.add(KindTrk, 100 + i, eta_mid - 120 + 60 * (i % 4),
            SectorW * sector - PhiHalf + 20 + 45 * (i / 4), 0, 0, 0);
    for (int i = 0; i < 8; i++) begin
      gen.add(KindTrk, 1000 + 37 * i, eta_mid + gen.tri_offset(30),
              SectorW * (sector + 1) - PhiHalf + 5 + 6 * i, 0, 0, 0);
      gen.add(KindClu, 1200 + 41 * i, eta_mid + gen.tri_offset(30),
              SectorW * (sector + 1) - PhiHalf + 5 + 6 * i, 0, 0, 1);
    end
    ev = gen.directed(t0, "halo_jet");
    ev.halo_region = region;
    return ev;
  endfunction

  task automatic queue_event(brm_event ev);
    while (cycle + 10 < ev.t0) tick();
    drv.add(ev);
  endtask

  // Tests
  task automatic run_random();
    start_traffic(n_events, "physics", cycle + 10);
    drain();
    check_counters();
  endtask

  // Pile-up accuracy run, judged afterwards by the NumPy model on the dump
  task automatic run_accuracy();
    start_traffic(n_events, "accuracy", cycle + 10);
    drain();
    check_counters();
  endtask

  task automatic run_muon();
    start_traffic(n_events, "muon", cycle + 10);
    drain();
    check_counters();
  endtask

  task automatic run_one_region();
    start_traffic(n_events, "one_region", cycle + 10);
    drain();
    check_counters();
  endtask

  task automatic run_corner();
    longint t0;
    int edges[$] = '{-58, -57, -1, 0, 1, 239, 296, 297};

    // Flat weight tables give every neutral weight 1.0, so that every
    // particle of these events leaves exactly once
    for (int b = 0; b < NBands; b++)
    for (int t = 0; t < `BRM_PU_WT_N; t++) reg_write(12'h200 + 12'(128 * b + 4 * t), 32'h8000);
    commit();
    t0 = cycle + 10;
    for (int v = 0; v < 4; v++) begin
      queue_event(corner_event(t0, v));
      t0 += EventPeriod;
    end
    for (int k = 0; k < NSectors; k++) begin
      foreach (edges[i]) begin
        for (int kind = 0; kind < 2; kind++) begin
          queue_event(boundary_event(t0, SectorW * k + edges[i], kind));
          t0 += EventPeriod;
        end
      end
    end
    for (int r = 0; r < NRegions; r++) begin
      queue_event(halo_event(t0, r));
      t0 += EventPeriod;
    end
    start_traffic(20, "physics", t0);
    drain();
    check_counters();
  endtask

  task automatic run_errors();
    error_kinds = '{
        "crc_object",
        "crc_trailer",
        "missing_header",
        "late_header",
        "missing_trailer",
        "too_many",
        "header_last",
        "header_id",
        "header_slot",
        "trailer_marker",
        "stray_closed",
        "stray_late",
        "stray_between",
        "vertex_missing",
        "vertex_repeated",
        "vertex_crc",
        "vertex_id",
        "vertex_nolast",
        "vertex_late"
    };
    start_traffic(n_events, "errors", cycle + 10);
    drain();
    check_counters();
    run_link_limits();
  endtask

  // Exactly at the object limit and one past it on the links at each type boundary
  task automatic run_link_limits();
    int links[$] = '{NTrk - 1, NTrk, NTrk + NClu - 1, NTrk + NClu, NObjLinks - 1};
    bit over_link[NLinks];
    brm_event ev;
    longint t0;

    t0 = cycle + 10;
    foreach (links[i]) begin
      over_link[links[i]] = 1;
      for (int over = 0; over < 2; over++) begin
        ev = gen.link_count(t0, links[i], link_limit(links[i]) + over);
        ev.expected_errors = over ? (1 << `BRM_FLAG_ERROR) | (1 << `BRM_FLAG_FRAMING) : 0;
        queue_event(ev);
        t0 += EventPeriod;
      end
    end
    drain();

    // One framing count on each boundary link and nothing else
    check_reg(12'h800, 32'(2 * links.size()), 32'hFFFF_FFFF, "EVENTS after the limit events");
    check_reg(12'h804, 32'(links.size()), 32'hFFFF_FFFF, "FLAGGED after the limit events");
    check_reg(12'h808, 0, 32'hFFFF_FFFF, "OVERRUNS after the limit events");
    for (int k = 0; k < NLinks; k++) begin
      for (int e = 0; e < 3; e++) begin
        check_reg(12'(12'h900 + 4 * (3 * k + e)), 32'(over_link[k] && e == 1), 32'hFFFF_FFFF,
                  $sformatf("LINK_ERR link %0d kind %0d after the limit events", k, e));
      end
    end
    if (flagged_pulses != links.size())
      $fatal(1, "m_flagged_event pulsed %0d times for the limit events, expected %0d",
             flagged_pulses, links.size());
    check_counters();
  endtask

  task automatic run_config();
    start_traffic(n_events, "physics", cycle + 10);
    while (traffic_left > 8) begin
      ticks($urandom_range(2500, 400));
      repeat ($urandom_range(4, 1)) random_cfg_write();
      ticks($urandom_range(100, 0));

      // The request rises in the start cycle of an event, which keeps the old
      // epoch, or in the cycle before it, while events are still coming
      while (traffic_left > 0 || drv.starts.size() != 0) begin
        if (drv.starts.size() != 0 &&
            drv.starts[0].t0 + drv.starts[0].start_off == cycle + 1 + commits_done % 2)
          break;
        tick();
      end
      commit();
      if (sb.parity0 >= 0)
        check_reg(12'h80C, 32'((sb.parity0 ^ sb.acks) & 1), 32'h3, "STATUS after commit");
    end
    drain();
    check_counters();
  endtask

  // Cycle of the traffic grid, 0 at the T0 of an event
  function automatic int grid_phase();
    return int'(((cycle - traffic_t0) % EventPeriod + EventPeriod) % EventPeriod);
  endfunction

  task automatic run_reset();
    bit [31:0] value;
    int        lost;

    // Short reset inside an event window. A spy write in its last cycle is
    // lost, and a read in the first cycle after it is answered.
    start_traffic(1000, "physics", cycle + 10);
    ticks(5 * EventPeriod);
    reg_write(SpyAddr, 32'h0000_2A15);
    check_reg(SpyAddr, 32'h0000_2A15, SpyAddrMask, "SPY_ADDR before rst_n");
    while (grid_phase() != 12) tick();
    stage_rst_n = 0;
    ticks($urandom_range(3, 1));
    stage_rst_n = 1;
    reg_write(SpyAddr, 32'h0000_0107);
    check_reg(SpyAddr, 0, SpyAddrMask, "SPY_ADDR read after rst_n, written in its last cycle");
    ticks(6 * EventPeriod);

    // Long reset. Configuration reads are answered during it, and an event
    // start and a spy write in the first cycle after it are taken.
    while (grid_phase() != 20) tick();
    stage_rst_n = 0;
    ticks(20);
    check_reg(12'h100, sb.shadow.read(12'h100), 32'h000F_FFFF, "LINK_CONE during rst_n");
    ticks(23);
    stage_rst_n = 1;
    traffic_t0  = cycle + 2 - gen.min_off;
    tick();
    reg_write(SpyAddr, 32'h0000_3F01);
    check_reg(SpyAddr, 32'h0000_3F01, SpyAddrMask, "SPY_ADDR written in the first cycle after rst_n");
    ticks(6 * EventPeriod);

    // Traffic goes on through a reset that is low from one event start to
    // the next, so both starts meet the edges of the reset and are lost
    keep_traffic = 1;
    while (!(drv.starts.size() != 0 && drv.starts[0].t0 + drv.starts[0].start_off == cycle + 1))
      tick();
    lost = starts_in_reset;
    stage_rst_n = 0;
    ticks(EventPeriod);
    stage_rst_n = 1;
    tick();
    keep_traffic = 0;
    if (starts_in_reset - lost != 2)
      $fatal(1, "%0d event starts met the reset from one start to the next, expected 2",
             starts_in_reset - lost);
    ticks(6 * EventPeriod);

    // Reset while an event is on the output streams
    while (!(m_axis_cand_tvalid[0] === 1'b1)) tick();
    ticks($urandom_range(40, 1));
    stage_rst_n = 0;
    ticks(3);
    stage_rst_n = 1;
    ticks(8 * EventPeriod);

    // Shadow reset alone: writes before it and in it are lost, a write in
    // the first cycle after it is kept
    reg_write(12'h100, 32'd50);
    reg_write(12'h108, 32'h0000_3004);
    ticks(30);
    stage_presetn = 0;
    reg_write(12'h120, 32'd6000);
    tick();
    reg_write(12'h104, 32'd5);
    ticks(2);
    stage_presetn = 1;
    reg_write(12'h140, 32'd77);
    check_reg(12'h100, 32'(`BRM_DEF_LINK_CONE), 32'h000F_FFFF, "LINK_CONE after presetn");
    check_reg(12'h104, 32'(`BRM_DEF_MUON_CONE), 32'h000F_FFFF, "MUON_CONE after presetn");
    check_reg(12'h120, sb.shadow.read(12'h120), 32'h000F_FFFF, "PU_R0 after presetn");
    check_reg(12'h140, 32'd77, 32'h0000_3FFF, "RES_THR0 written after presetn");
    commit();
    ticks(8 * EventPeriod);

    // Configuration reset alone. Events that spanned it would run with two
    // configurations, so it comes with no event in flight. The event that
    // starts in the first cycle after it runs on the defaults, and a COMMIT
    // requested in that cycle is copied at once and used from the next event.
    reg_write(12'h100, 32'd3000);
    reg_write(12'h148, 32'd0);
    commit();
    ticks(8 * EventPeriod);
    traffic_left = 0;
    drain();
    ticks(`BRM_COMMIT_DRAIN);
    stage_cfg_rst_n = 0;
    ticks(3);
    stage_cfg_rst_n = 1;
    start_traffic(6, "physics", cycle + 1 - gen.min_off);
    commit();
    drain();
    check_reg(12'h80C, 32'((sb.parity0 ^ sb.acks) & 1), 32'h3, "STATUS after the configuration reset");
    start_traffic(1000, "physics", cycle + 10);
    ticks(8 * EventPeriod);

    // Non-default active configuration, then all three resets together load the defaults
    reg_write(12'h100, 32'd3000);
    reg_write(12'h148, 32'd0);
    commit();
    ticks(8 * EventPeriod);
    while (grid_phase() != 25) tick();
    stage_rst_n = 0;
    stage_presetn = 0;
    stage_cfg_rst_n = 0;
    ticks(45);
    stage_rst_n = 1;
    stage_presetn = 1;
    stage_cfg_rst_n = 1;
    traffic_t0 = cycle + 2 - gen.min_off;
    reg_read(12'h100, value);
    if (value[19:0] != `BRM_DEF_LINK_CONE) $fatal(1, "LINK_CONE %0d after full reset", value[19:0]);
    ticks(8 * EventPeriod);

    traffic_left = 0;
    drain();
    check_counters();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "inst_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pileup=%d", pileup)) pileup = 40;
    if (!$value$plusargs("skew=%d", skew)) skew = -1;
    full = $test$plusargs("full") || test == "inst_random" || test == "inst_one_region";
    if ($test$plusargs("nofull")) full = 0;
    case (test)
      "inst_random": n_events = 2000;
      "inst_one_region": n_events = 50;
      "inst_muon": n_events = 400;
      "inst_errors": n_events = 400;
      "inst_config": n_events = 400;
      "inst_accuracy": n_events = 2000;
      default: n_events = 0;
    endcase
    void'($value$plusargs("events=%d", n_events));
    process::self().srandom(seed);
    if (skew < 0) skew = $urandom_range(3, 0);
    max_cycles = 100000 + 70 * longint'(n_events);

    dump_fd = 0;
    if ($value$plusargs("dump=%s", dump_dir)) begin
      dump_fd = $fopen({dump_dir, "/events.csv"}, "w");
      if (dump_fd == 0) $fatal(1, "cannot open %s/events.csv", dump_dir);
    end
    gen = new(pileup, full, skew);
    void'($value$plusargs("late_last=%d", gen.late_last));
    drv = new();
    sb = new();
    cycle = 0;
    traffic_left = 0;
    rst_n = 0;
    presetn = 0;
    cfg_rst_n = 0;
    cfg_commit_req = 0;
    $display("%s: seed %0d pileup %0d full %0d slot %0d first id %08h start offset %0d", test,
             seed, pileup, full, gen.slot, gen.next_id, gen.min_off);
    power_on();

    case (test)
      "inst_random": run_random();
      "inst_one_region": run_one_region();
      "inst_muon": run_muon();
      "inst_corner": run_corner();
      "inst_errors": run_errors();
      "inst_config": run_config();
      "inst_reset": run_reset();
      "inst_accuracy": run_accuracy();
      default: $fatal(1, "unknown test %s", test);
    endcase

    sb.cov.report();
    $display("latency at the instance ports: %0d..%0d cycles, event starts every %0d..%0d cycles",
             sb.latency_min, sb.latency_max, sb.start_gap_min, sb.start_gap_max);
    $display("output events every %0d..%0d cycles, %0d back-to-back pairs %0d cycles apart",
             sb.out_gap_min, sb.out_gap_max, sb.back_to_back, EventPeriod);
    // Continuous traffic must leave one event every period, every pair
    if ((test == "inst_random" || test == "inst_muon" || test == "inst_one_region" ||
         test == "inst_accuracy") && (sb.events_out < 2 || sb.back_to_back != sb.events_out - 1))
      $fatal(1, "%0d of %0d consecutive output events were %0d cycles apart", sb.back_to_back,
             sb.events_out - 1, EventPeriod);
    $display(
        "throughput: %0d events started, %0d checked (%0d flagged), %0d beats on each stream, %0d commits",
        sb.events_started, sb.events_out, sb.events_flagged, sb.beats_out, commits_done);
    $display(
        "TEST PASSED %s: %0d events checked, latency %0d..%0d, %0d register checks, %0d unique-exit checks",
        test, sb.events_out, sb.latency_min, sb.latency_max, reg_checks, sb.unique_checked);
    if (dump_fd != 0) $fclose(dump_fd);
    $finish;
  end

endmodule
`default_nettype wire
