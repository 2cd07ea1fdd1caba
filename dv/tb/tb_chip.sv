`default_nettype none
// Chip-level testbench for brm_top
module tb_chip;
  import brm_tb_pkg::*;
  import brm_chip_pkg::*;

  // Clock, one cycle is 10 time units
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                     rst_n;
  logic                     s_apb_presetn;
  logic [ LaneLinks*64-1:0] s_axis_link_tdata;
  logic [    LaneLinks-1:0] s_axis_link_tvalid;
  logic [    LaneLinks-1:0] s_axis_link_tlast;
  wire  [    LaneLinks-1:0] s_axis_link_tready;
  wire  [OutStreams*64-1:0] m_axis_cand_tdata;
  wire  [   OutStreams-1:0] m_axis_cand_tvalid;
  wire  [   OutStreams-1:0] m_axis_cand_tlast;
  wire  [OutStreams*48-1:0] m_axis_cand_tuser;
  wire  [    NLanes*64-1:0] m_axis_jet_tdata;
  wire  [       NLanes-1:0] m_axis_jet_tvalid;
  wire  [       NLanes-1:0] m_axis_jet_tlast;
  wire  [    NLanes*48-1:0] m_axis_jet_tuser;
  wire  [    NLanes*64-1:0] m_axis_tau_tdata;
  wire  [       NLanes-1:0] m_axis_tau_tvalid;
  wire  [       NLanes-1:0] m_axis_tau_tlast;
  wire  [    NLanes*48-1:0] m_axis_tau_tuser;
  logic [             15:0] s_apb_paddr;
  logic                     s_apb_psel;
  logic                     s_apb_penable;
  logic                     s_apb_pwrite;
  logic [             31:0] s_apb_pwdata;
  logic [              3:0] s_apb_pstrb;
  logic [              2:0] s_apb_pprot;
  wire  [             31:0] s_apb_prdata;
  wire                      s_apb_pready;
  wire                      s_apb_pslverr;
  wire                      irq;

  brm_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_presetn     (s_apb_presetn),
      .s_axis_link_tdata (s_axis_link_tdata),
      .s_axis_link_tvalid(s_axis_link_tvalid),
      .s_axis_link_tlast (s_axis_link_tlast),
      .s_axis_link_tready(s_axis_link_tready),
      .m_axis_cand_tdata (m_axis_cand_tdata),
      .m_axis_cand_tvalid(m_axis_cand_tvalid),
      .m_axis_cand_tlast (m_axis_cand_tlast),
      .m_axis_cand_tuser (m_axis_cand_tuser),
      .m_axis_jet_tdata  (m_axis_jet_tdata),
      .m_axis_jet_tvalid (m_axis_jet_tvalid),
      .m_axis_jet_tlast  (m_axis_jet_tlast),
      .m_axis_jet_tuser  (m_axis_jet_tuser),
      .m_axis_tau_tdata  (m_axis_tau_tdata),
      .m_axis_tau_tvalid (m_axis_tau_tvalid),
      .m_axis_tau_tlast  (m_axis_tau_tlast),
      .m_axis_tau_tuser  (m_axis_tau_tuser),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq)
  );

  string              test;
  string              mode;
  int                 seed;
  int                 n_events;
  int                 pileup;
  bit                 full;
  longint             cycle;
  longint             max_cycles;
  brm_apb_driver      apb;
  brm_lane_driver     lanes;
  brm_chip_scoreboard sb;
  brm_jet_scoreboard  jets;
  brm_tau_scoreboard  taus;
  brm_tm_model        tm;
  brm_chip_expect     tm_events         [$];
  string              tm_cases;

  bit                 stage_rst_n;
  bit                 stage_presetn;
  bit                 rst_n_last;
  longint             release_cycle;
  bit                 locked            [NLanes];
  int                 skipped_headers;
  int                 reg_checks;
  int                 commits_done;
  longint             commit_wait_max;
  int                 tvalid_first_reset_cycle;
  longint             presetn_release_cycle;
  logic [LaneLinks-1:0] tready_at_release;
  int                 findings;
  int                 write_waits = 0;
  bit                 write_timed = 0;

  // The irq pin is judged from the first cycle after the power-up reset edge
  localparam int IrqFirstCycle = 2;
  bit                 edge_cases_required = 0;
  int                 edge_source = 0;

  // Instance stream faults in front of the collector. They sit on one lane
  // and stream, because Verilator takes a force only with a constant select.
  localparam int FaultLane = 2;
  localparam int FaultStream = 3;
  localparam int FaultValidLsb = NStreams * FaultLane;
  localparam int FaultIdLsb = 48 * (NStreams * FaultLane + FaultStream);
  localparam int FaultValid = 0;
  localparam int FaultId = 1;
  longint             fault_cycle[$];
  int                 fault_kind[$];
  bit [31:0]          fault_id;
  bit                 fault_on;

  // One clock cycle: drive at the falling edge, sample what the DUT shows before the next rise
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > max_cycles) $fatal(1, "watchdog: test %s still running at cycle %0d", test, cycle);
    if (apb.waits > 4 * `BRM_COMMIT_DRAIN)
      $fatal(1, "watchdog: APB access to %04h waited %0d cycles", apb.paddr, apb.waits);

    rst_n_last = rst_n;
    rst_n = stage_rst_n;
    sb.reset_level(!rst_n, cycle);
    if (rst_n && !rst_n_last) release_cycle = cycle;
    if (s_apb_presetn && !stage_presetn) sb.on_presetn(cycle);
    if (!s_apb_presetn && stage_presetn) begin
      presetn_release_cycle = cycle;
      sb.irq.presetn_rise(cycle);
    end
    s_apb_presetn = stage_presetn;

    apb.drive(cycle);
    s_apb_psel = apb.psel;
    s_apb_penable = apb.penable;
    s_apb_pwrite = apb.pwrite;
    s_apb_paddr = apb.paddr;
    s_apb_pwdata = apb.pwdata;
    s_apb_pstrb = apb.pstrb;
    s_apb_pprot = 3'($urandom);

    lanes.drive(cycle);
    s_axis_link_tdata  = lanes.tdata;
    s_axis_link_tvalid = lanes.tvalid;
    s_axis_link_tlast  = lanes.tlast;

    plant_faults();

    #1;
    if (tm == null) for (int s = 0; s < NLanes; s++) if (lanes.started[s] != null) grid_point(s, lanes.started[s]);
    for (int s = 0; s < NLanes; s++)
    sb.sample(s, cycle, rst_n_last, m_axis_cand_tdata[NStreams*64*s+:NStreams*64],
              m_axis_cand_tvalid[NStreams*s+:NStreams], m_axis_cand_tlast[NStreams*s+:NStreams],
              m_axis_cand_tuser[NStreams*48*s+:NStreams*48]);
    if (!rst_n && rst_n_last && m_axis_cand_tvalid != 0) tvalid_first_reset_cycle++;
    if (cycle >= IrqFirstCycle) sb.irq.pin(cycle, irq);

    if (rst_n && rst_n_last && s_axis_link_tready !== {LaneLinks{1'b1}})
      $fatal(1, "s_axis_link_tready %h at cycle %0d with rst_n high", s_axis_link_tready, cycle);
    if (rst_n && !rst_n_last) tready_at_release = s_axis_link_tready;
    if (!rst_n && !rst_n_last && s_axis_link_tready !== {LaneLinks{1'b0}})
      $fatal(1, "s_axis_link_tready %h at cycle %0d with rst_n low", s_axis_link_tready, cycle);

    apb.sample(cycle, s_apb_pready, s_apb_prdata, s_apb_pslverr);

    if (!rst_n && rst_n_last) begin
      sb.on_rst();
      for (int s = 0; s < NLanes; s++) locked[s] = 0;
    end
  endtask

  // Jet and tau streams, sampled once tick has checked the cycle's candidates. This
  // runs outside tick because Verilator inlines every call of tick, and the
  // sampling would be copied into each.
  always @(negedge clk) begin
    #2;
    if (jets != null) begin
      jets.sample_all(cycle, rst_n_last, m_axis_cand_tdata, m_axis_cand_tvalid, m_axis_cand_tuser,
                      m_axis_jet_tdata, m_axis_jet_tvalid, m_axis_jet_tlast, m_axis_jet_tuser);
      if (!rst_n && rst_n_last) jets.on_rst();
    end
    if (taus != null) begin
      taus.sample_all(cycle, rst_n_last, m_axis_cand_tdata, m_axis_cand_tvalid, m_axis_cand_tuser,
                      m_axis_tau_tdata, m_axis_tau_tvalid, m_axis_tau_tlast, m_axis_tau_tuser);
      if (!rst_n && rst_n_last) taus.on_rst();
    end
  end

  // Distributor model of the directed lane schedules, stepped outside tick
  // for the same reason
  longint tm_stepped = -1;
  always @(negedge clk) begin
    #2;
    if (tm != null && cycle != tm_stepped) begin
      tm_stepped = cycle;
      tm.step(cycle, !rst_n, lanes.tdata, lanes.tvalid, lanes.tlast, sb.chip_counts);
      tm_starts();
    end
  end

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  // A fault holds for one cycle, so the collector samples it at the end of it
  task automatic plant_faults();
    if (fault_on) begin
      release u_dut.cand_tvalid[FaultValidLsb+:NStreams];
      release u_dut.cand_tuser[FaultIdLsb+:32];
      fault_on = 0;
    end
    while (fault_cycle.size() != 0 && fault_cycle[0] <= cycle) begin
      if (fault_cycle[0] == cycle) begin
        if (fault_kind[0] == FaultValid) force u_dut.cand_tvalid[FaultValidLsb+:NStreams] = '0;
        else force u_dut.cand_tuser[FaultIdLsb+:32] = fault_id;
        fault_on = 1;
      end
      void'(fault_cycle.pop_front());
      void'(fault_kind.pop_front());
    end
  endtask

  // Lock rule: after rst_n a slot takes the first header that follows 8 quiet cycles
  function automatic void grid_point(int lane, brm_event ev);
    brm_chip_expect x;
    if (!rst_n) return;
    if (!locked[lane]) begin
      if (cycle - release_cycle < LockQuiet - 2) begin
        skipped_headers++;
        sb.chip_counts.add(RegTmErrors, cycle + CountTmErrorsAt, cycle, 1);
        return;
      end
      locked[lane] = 1;
      x = sb.add(lane, ev, cycle);
      if (cycle - release_cycle < LockQuiet + 2) x.optional = 1;
      return;
    end
    void'(sb.add(lane, ev, cycle));
  endfunction

  // Directed lane schedules: the distributor model issues the starts. An
  // event whose slot locked on a later header than its earliest one is seen
  // by the instance from the new grid point, so its beats move with it.
  function automatic void tm_starts();
    brm_event planned;
    brm_event ev;
    brm_chip_expect x;
    tm_claim_t c;
    beat_t b;
    int shift;
    foreach (tm.claims[i]) begin
      c = tm.claims[i];
      if (c.advance != 0)
        $display("cycle %0d: slot %0d locks early on lane %0d, advance %0d", cycle, c.slot, c.lane, c.advance);
      planned = null;
      while (lanes.sent[c.lane].size() != 0 && lanes.sent[c.lane][0].t0 < cycle - 2 * EventPeriod)
        void'(lanes.sent[c.lane].pop_front());
      foreach (lanes.sent[c.lane][j])
      if (lanes.sent[c.lane][j].t0 >= c.grid - HdrLast && lanes.sent[c.lane][j].t0 <= c.grid + HdrLast)
        planned = lanes.sent[c.lane][j];
      if (planned == null)
        $fatal(1, "start of slot %0d on lane %0d at grid point %0d with no event sent there", c.slot, c.lane, c.grid);
      if (planned.start_id != c.id)
        $fatal(1, "start of slot %0d at grid point %0d with id %08h, event sent with id %08h", c.slot, c.grid,
               c.id, planned.start_id);
      shift = int'(c.grid - planned.t0);
      if (shift == 0) begin
        ev = planned;
        ev.start_off = c.offset;
      end else begin
        ev = new(planned.seq, planned.id, planned.slot, c.grid, c.offset);
        ev.kind = $sformatf("%s, grid point moved by %0d", planned.kind, shift);
        ev.taus = planned.taus;
        for (int k = 0; k < NLinks; k++)
        foreach (planned.beats[k][j]) begin
          b = planned.beats[k][j];
          b.t -= shift;
          ev.beats[k].push_back(b);
        end
      end
      x = sb.add(c.slot, ev, c.grid, c.advance);
      x.input_grid = planned.t0;
      tm_events.push_back(x);
      ev.start_cycle = c.grid + c.offset;
      $display("cycle %0d: slot %0d starts on lane %0d, grid point %0d, offset %0d, id %08h", cycle, c.slot,
               c.lane, c.grid, c.offset, c.id);
    end
  endfunction

  task automatic wait_phase(int lane, int phase);
    while (lanes.phase(lane, cycle + 1) != phase) tick();
  endtask

  // APB transfers
  task automatic apb_access(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                            output bit [31:0] rdata, output bit slverr);
    if (!apb.busy()) apb.start(write, addr, wdata, strb);
    do tick(); while (!apb.done);
    if (write && apb.waits < 4) begin
      write_waits = apb.waits;
      write_timed = 1;
    end
    rdata  = apb.rdata;
    slverr = apb.slverr;
    if (write && !slverr && s_apb_presetn) sb.on_write(addr, wdata, strb);
    if (write && !slverr && s_apb_presetn && addr == RegCommit && wdata[0])
      sb.on_commit_write(apb.end_cycle);
    if (write && !slverr && s_apb_presetn && addr == RegCntClear) sb.on_cnt_clear(apb.setup_cycle + 1, wdata, strb);

    // Interrupt registers, by the first cycle of the access phase
    if (!slverr && s_apb_presetn && addr == RegIrqStatus) begin
      if (write) sb.irq.clear(apb.setup_cycle + 1, wdata & strobe_bits(strb));
      else sb.irq.read(apb.setup_cycle + 1, rdata);
    end
    if (write && !slverr && s_apb_presetn && addr == RegIrqMask) sb.irq.mask_write(apb.setup_cycle + 1, wdata, strb);
  endtask

  function automatic bit [31:0] strobe_bits(bit [3:0] strb);
    bit [31:0] bits;
    for (int b = 0; b < 4; b++) bits[8*b+:8] = {8{strb[b]}};
    return bits;
  endfunction

  // A check whose failure is reported at the end of the test, so the later steps still run
  function automatic void finding(string what);
    $display("FAIL %s", what);
    findings++;
  endfunction

  // Access phase of the write lands on the given cycle. The wait-state count
  // of a write that COMMIT does not hold is not specified, so we take the
  // count of the last such write.
  task automatic apb_write_at(longint when, bit [15:0] addr, bit [31:0] data);
    if (when < cycle + 2 + write_waits)
      $fatal(1, "APB write to %04h planned for cycle %0d, now %0d", addr, when, cycle);
    while (cycle < when - 2 - write_waits) tick();
    apb_write(addr, data);
    if (apb.end_cycle != when)
      $fatal(1, "APB write to %04h ended at cycle %0d, planned for %0d", addr, apb.end_cycle, when);
  endtask

  function automatic longint next_grid(int lane, longint after);
    return after + (EventPeriod - lanes.phase(lane, after)) % EventPeriod;
  endfunction

  // Cycle after the first cycle of the access phase of the last transfer
  function automatic longint access_next();
    return apb.setup_cycle + 2;
  endfunction

  // SOFT_RESET write with its access phase on a cycle drawn from the next 60.
  // A write that sets the bit goes, on a coin toss or when late is set, into
  // the four cycles before beat 47 of an event of the lane, which still
  // leaves whole while the reset clears its counts.
  task automatic soft_reset(int lane, bit hold, bit late = 0);
    longint when;
    longint last_beat;
    bit [31:0] held;

    // A first write of the value SOFT_RESET holds gives the wait-state count
    if (!write_timed) begin
      held = 0;
      for (int s = 0; s < NLanes; s++) held[s] = sb.soft_active[s];
      apb_write(RegSoftReset, held);
    end

    when = cycle + 3 + write_waits + $urandom_range(EventPeriod - 1, 0);
    if (hold && (late || $urandom_range(1, 0) == 1)) begin
      last_beat = sb.next_last_beat(lane, cycle + 6);
      if (last_beat >= 0) when = last_beat - $urandom_range(4, 1) + write_waits;
    end
    apb_write_at(when, RegSoftReset, hold ? 32'(1 << lane) : 32'h0);
    if (hold) sb.soft_begin(lane, access_next());
    else sb.soft_end(lane, access_next());
  endtask

  task automatic apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    bit slverr;
    apb_access(1, addr, data, strb, unused, slverr);
    if (slverr) $fatal(1, "APB write %08h to %04h at cycle %0d: PSLVERR", data, addr, cycle);
  endtask

  task automatic apb_read(bit [15:0] addr, output bit [31:0] value);
    bit slverr;
    apb_access(0, addr, 0, 0, value, slverr);
    if (slverr) $fatal(1, "APB read of %04h at cycle %0d: PSLVERR", addr, cycle);
  endtask

  task automatic apb_check(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask, string what,
                           bit expect_slverr = 0);
    bit [31:0] value;
    bit slverr;
    apb_access(0, addr, 0, 0, value, slverr);
    if (slverr != expect_slverr || (!expect_slverr && (value & mask) != (expected & mask)))
      $fatal(1, "register %s at %04h, read at cycle %0d: expected %08h PSLVERR %0d, observed %08h PSLVERR %0d",
             what, addr, cycle, expected & mask, expect_slverr, value & mask, slverr);
    reg_checks++;
  endtask

  // An instance in soft reset refuses the access
  task automatic check_status(string when);
    for (int i = 0; i < NLanes; i++)
      apb_check(inst_reg(i, InstStatus), {30'h0, 1'b0, sb.active_parity(i)}, 32'h3, $sformatf(
                "STATUS of instance %0d %s", i, when), sb.soft_active[i]);
  endtask

  // Poll COMMIT until it clears. A read whose access phase begins in the
  // second cycle after the last copy or later returns 0.
  task automatic wait_commit_clear(bit expect_pending);
    bit [31:0] value;
    int polls;
    polls = 0;
    do begin
      apb_read(RegCommit, value);
      if (polls == 0 && expect_pending && !value[0])
        $fatal(1, "COMMIT read 0 right after it was set within the drain of the previous commit");
      if (value[0] != (apb.end_cycle - 1 <= sb.copy_done() + 1))
        $fatal(
            1,
            "COMMIT read %0d with its access phase at cycle %0d, last copy predicted at %0d",
            value[0],
            apb.end_cycle - 1,
            sb.copy_done()
        );
      polls++;
    end while (value[0]);
  endtask

  // COMMIT, then poll until every instance has copied. The access phase of the
  // write can be placed on a given cycle.
  task automatic commit(bit expect_pending, longint access = -1);
    longint t0;
    t0 = (access < 0) ? cycle : access;
    sb.on_commit_req(cycle);
    if (access < 0) apb_write(RegCommit, 32'h1);
    else apb_write_at(access + 1, RegCommit, 32'h1);
    wait_commit_clear(expect_pending);
    sb.on_commit_ack();
    commits_done++;
    if (cycle - t0 > commit_wait_max) commit_wait_max = cycle - t0;
    if (cycle - t0 > `BRM_COMMIT_DRAIN + 40)
      $fatal(1, "COMMIT took %0d cycles to clear", cycle - t0);
    check_status("after COMMIT cleared");
  endtask

  task automatic drain();
    while (!(lanes.idle() && sb.idle() && jets.idle() && taus.idle())) tick();
    ticks(20);
  endtask

  // Counter reads against the model in the cycle of their access phase
  task automatic check_counter(int inst, bit [11:0] offset, string what);
    bit [31:0] value;
    bit [31:0] expected;
    bit slverr;
    apb_access(0, inst_reg(inst, offset), 0, 0, value, slverr);
    expected = sb.counter_value(inst, offset, apb.setup_cycle + 1);
    if (slverr || value != expected)
      $fatal(1, "register %s at %04h, read at cycle %0d: expected %08h, observed %08h PSLVERR %0d",
             what, inst_reg(inst, offset), cycle, expected, value, slverr);
    reg_checks++;
  endtask

  task automatic check_chip_counter(bit [15:0] addr, string what);
    bit [31:0] value;
    bit [31:0] expected;
    bit slverr;
    apb_access(0, addr, 0, 0, value, slverr);
    expected = sb.chip_counter(addr, apb.setup_cycle + 1);
    if (slverr || value != expected)
      $fatal(1, "register %s at %04h, read at cycle %0d: expected %08h, observed %08h PSLVERR %0d",
             what, addr, cycle, expected, value, slverr);
    reg_checks++;
  endtask

  // Counter reads placed next to a count, judged after the drain, when the
  // model has predicted every event that counts by then. Lane -1 is a chip
  // counter.
  typedef struct {
    int lane;
    bit [15:0] addr;
    longint access;
    bit [31:0] value;
    string what;
  } edge_read_t;
  edge_read_t edge_reads[$];

  task automatic counter_read_at(int lane, bit [15:0] addr, longint access, string what);
    edge_read_t r;
    bit slverr;
    if (access < cycle + 2) $fatal(1, "read of %s planned for cycle %0d, now %0d", what, access, cycle);
    while (cycle < access - 2) tick();
    r.addr = addr;
    r.lane = lane;
    r.access = access;
    r.what = what;
    apb.start(0, (lane < 0) ? addr : inst_reg(lane, addr[11:0]), 0, 0);
    apb_access(0, apb.paddr, 0, 0, r.value, slverr);
    if (slverr || apb.setup_cycle + 1 != access)
      $fatal(1, "read of %s: access phase at %0d, planned %0d, PSLVERR %0d", what, apb.setup_cycle + 1,
             access, slverr);
    edge_reads.push_back(r);
  endtask

  // A read whose access phase begins in cycle X sees an instance count that
  // lands in X + 1 and a chip count that lands in X. Reads at one cycle
  // either side of a landing alternate with the parity of n.
  task automatic counter_edge(int lane, bit [11:0] offset, longint landing, int n, string what);
    counter_read_at(lane, 16'(offset), landing - 1 - (n % 2), $sformatf(
                    "%s of instance %0d, count due in cycle %0d", what, lane, landing));
  endtask

  function automatic void check_edge_reads();
    bit [31:0] expected;
    foreach (edge_reads[i]) begin
      expected = (edge_reads[i].lane < 0) ? sb.chip_counter(edge_reads[i].addr, edge_reads[i].access) :
          sb.counter_value(edge_reads[i].lane, edge_reads[i].addr[11:0], edge_reads[i].access);
      if (edge_reads[i].value != expected)
        finding($sformatf("%s, read with its access phase at cycle %0d: expected %0d, observed %0d",
                          edge_reads[i].what, edge_reads[i].access, expected, edge_reads[i].value));
    end
    $display("%0d counter reads next to a count checked", edge_reads.size());
  endfunction

  // Next cycle from a given one in which a counter of the lane takes the
  // count of an event, for a count due at offset at from the grid point
  function automatic longint next_landing(int lane, longint from, int at);
    longint c;
    c = from;
    while (lanes.phase(lane, c) != at % EventPeriod) c++;
    return c;
  endfunction

  task automatic check_instance_counters(bit all_links);
    for (int i = 0; i < NLanes; i++) begin
      check_counter(i, InstEvents, $sformatf("EVENTS of instance %0d", i));
      check_counter(i, InstFlagged, $sformatf("FLAGGED of instance %0d", i));
      check_counter(i, InstOverruns, $sformatf("OVERRUNS of instance %0d", i));
      if (!all_links) continue;
      for (int a = 0; a < 3 * NLinks; a++)
      check_counter(i, InstLinkErr + 12'(4 * a),
                    $sformatf("LINK_ERR of instance %0d link %0d kind %0d", i, a / 3, a % 3));
      for (int a = 0; a < 3 * NRegions; a++)
      check_counter(i, InstTrunc + 12'(4 * a),
                    $sformatf("TRUNC of instance %0d region %0d type %0d", i, a / 3, a % 3));
    end
  endtask

  task automatic start_traffic(int count);
    lanes.start(cycle + 40, count);
  endtask

  // Mode 1: random full-occupancy traffic on all lanes
  task automatic run_random();
    bit [31:0] value;
    int lane;
    int region;
    start_traffic(n_events);
    ticks(400);

    // EVENTS and TRUNC read one cycle either side of the cycle they count in
    for (int n = 0; n < 4 * NLanes; n++) begin
      lane = n % NLanes;
      if ((n / NLanes) % 2 == 0) begin
        counter_edge(lane, InstEvents, next_landing(lane, cycle + 8, CountEventsAt), n / NLanes / 2,
                     "EVENTS");
      end else begin
        region = $urandom_range(NRegions - 1, 0);
        counter_edge(lane, trunc_reg(region, KindTrk), next_landing(lane, cycle + 8, CountTruncAt),
                     n / NLanes / 2, $sformatf("TRUNC region %0d tracks", region));
      end
    end

    drain();
    check_edge_reads();
    check_instance_counters(1);
    apb_check(RegTmErrors, 0, '1, "TM_ERRORS");
    apb_check(RegSubstituted, 0, '1, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
    apb_check(RegDiscarded, 0, '1, "DISCARDED");
  endtask

  // Mode 2: configuration writes and COMMIT under traffic
  task automatic run_config();
    bit [31:0] value;
    int n;
    int lane;
    longint after;
    longint grid;
    start_traffic(n_events);
    ticks(400);
    while (!lanes.idle() && lanes.events_left > 60) begin
      apb_write(RegLinkCone, $urandom_range(3000, 100));
      n = $urandom_range(NRes - 1, 0);
      apb_write(RegResThr + 16'(4 * n), $urandom_range(200, 0));
      apb_write(RegEpWindow, {16'h0, 8'($urandom_range(64, 16)), 8'($urandom_range(16, 4))},
                4'($urandom_range(15, 1)));
      apb_check(RegLinkCone, sb.shadow.read(12'h100), 32'h000F_FFFF, "LINK_CONE shadow");
      apb_check(RegResThr + 16'(4 * n), sb.shadow.read(12'h140 + 12'(4 * n)), 32'h0000_3FFF,
                "RES_THR shadow");

      // Copy in the cycle in which an event starts at the instance, which keeps
      // the old epoch, or in the cycle before, after any drain has ended
      lane = commits_done % NLanes;
      after = cycle + 20;
      if (sb.copy_done() + `BRM_COMMIT_DRAIN > after) after = sb.copy_done() + `BRM_COMMIT_DRAIN;
      grid = next_grid(lane, after);
      commit(0, grid + DistStages - 1 - commits_done % 2);

      // Second COMMIT inside the drain: reads 1, and a shadow write waits for it
      if ($urandom_range(1, 0)) begin
        apb_write(RegMuonCone, $urandom_range(4000, 500));
        sb.on_commit_req(cycle);
        apb_write(RegCommit, 32'h1);
        apb_check(RegCommit, 32'h1, 32'h1, "COMMIT inside the drain");
        apb_write(RegLinkCone, $urandom_range(3000, 100));
        if (apb.waits == 0) $fatal(1, "shadow write during a pending COMMIT got no wait states");
        sb.on_commit_ack();
        commits_done++;
        apb_check(RegCommit, 32'h0, 32'h1, "COMMIT after the held write");
        check_status("after the held write");
      end
      ticks($urandom_range(500, 150));
    end
    drain();
    check_instance_counters(0);
    if (sb.parity_seen[0] == 0 || sb.parity_seen[1] == 0)
      $fatal(1, "events saw only one epoch parity (%0d/%0d)", sb.parity_seen[0], sb.parity_seen[1]);
  endtask

  // Mode 3: rst_n in a window, s_apb_presetn, soft reset of one instance
  task automatic run_reset();
    bit [31:0] value;
    int victim;
    start_traffic(n_events);
    ticks(500);
    apb_write(RegLinkCone, 32'd900);
    apb_write(RegResThr + 16'd12, 32'd5);
    commit(0);
    ticks(200);

    // rst_n three cycles into slot 2's header window, an instance read while it is low
    wait_phase(2, 3);
    stage_rst_n = 0;
    tick();
    apb_check(inst_reg(1, InstEvents), 0, 0, "EVENTS of instance 1 while rst_n is low", 1);
    apb_check(RegId, ChipId, '1, "ID while rst_n is low");
    ticks(25 - 7);
    stage_rst_n = 1;
    apb.start(0, inst_reg(0, InstEvents), 0, 0);
    apb_check(inst_reg(0, InstEvents), 0, '1, "EVENTS of instance 0 in the first cycle after rst_n");
    if (apb.setup_cycle != release_cycle)
      $fatal(1, "access after rst_n set up at cycle %0d, release at %0d", apb.setup_cycle, release_cycle);
    ticks(700);

    // s_apb_presetn alone: the shadow goes back to defaults, the active bank stays
    apb_write(RegLinkCone, 32'd1234);
    stage_presetn = 0;
    ticks(4);
    stage_presetn = 1;
    apb.start(0, RegLinkCone, 0, 0);
    apb_check(RegLinkCone, 32'(`BRM_DEF_LINK_CONE), '1, "LINK_CONE in the first cycle after s_apb_presetn");
    apb_check(RegIrqMask, 0, '1, "IRQ_MASK after s_apb_presetn");
    ticks(300);

    // A COMMIT pending inside the drain is dropped by s_apb_presetn
    apb_write(RegMuonCone, 32'd3000);
    commit(0);
    apb_write(RegLinkCone, 32'd300);
    sb.on_commit_req(cycle);
    apb_write(RegCommit, 32'h1);
    apb_check(RegCommit, 32'h1, 32'h1, "COMMIT inside the drain");
    stage_presetn = 0;
    ticks(3);
    stage_presetn = 1;
    apb.start(0, RegCommit, 0, 0);
    apb_check(RegCommit, 32'h0, 32'h1, "COMMIT in the first cycle after s_apb_presetn");
    ticks(400);
    check_status("after the dropped COMMIT");
    ticks(300);

    // Soft reset of one instance
    victim = 3;
    soft_reset(victim, 1);
    apb_check(inst_reg(victim, InstEvents), 0, 0, "EVENTS of the instance in soft reset", 1);
    apb_check(inst_reg(victim - 1, InstEvents), 0, 0, "EVENTS of a running instance", 0);
    ticks(250);
    soft_reset(victim, 0);
    check_counter(victim, InstEvents, "EVENTS right after the soft reset");
    drain();
    if (sb.events_subst == 0) $fatal(1, "soft reset produced no substituted event");
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");

    // A slot that is not locked has no header window, so the headers it skips count once each
    apb_check(RegTmErrors, skipped_headers, '1, "TM_ERRORS");
  endtask

  // Mode 4: CRC errors, corrupt ids and stray headers
  task automatic run_errors();
    bit [31:0] value;
    bit [31:0] irq_expected;
    longint grid;
    edge_read_t plan[$];
    edge_read_t r;
    longint stray;
    int n;
    brm_chip_sequence::link_errors(lanes, n_events / NLanes, 9);
    start_traffic(n_events);

    // FLAGGED of every injected event, LINK_ERR of the earliest header's link
    // for a corrupt id, and TM_ERRORS and DISCARDED for a stray header, read
    // next to the cycle they count in. The stray header and its trailer are
    // discarded words of two cycles.
    for (int s = 0; s < NLanes; s++)
    foreach (lanes.inject[s][e]) begin
      grid = lanes.grid_base[s] + EventPeriod * e;
      if (lanes.inject[s][e] == "tm_stray") begin
        stray = grid + StrayAt;
        sb.chip_counts.add(RegTmErrors, stray + CountTmErrorsAt, stray, 1);
        sb.chip_counts.add(RegDiscarded, stray + CountDiscardedAt, stray, 1);
        sb.chip_counts.add(RegDiscarded, stray + 1 + CountDiscardedAt, stray + 1, 1);
        r.lane = -1;
        r.addr = RegTmErrors;
        r.access = stray + CountTmErrorsAt;
        r.what = $sformatf("TM_ERRORS, stray header of lane %0d at cycle %0d", s, stray);
        plan.push_back(r);
        r.addr = RegDiscarded;
        r.access = stray + 1 + CountDiscardedAt;
        r.what = $sformatf("DISCARDED, stray trailer of lane %0d at cycle %0d", s, stray + 1);
        plan.push_back(r);
        continue;
      end
      r.lane = s;
      r.addr = 16'(InstFlagged);
      r.access = grid + CountFlaggedAt;
      r.what = "FLAGGED";
      plan.push_back(r);
      if (lanes.inject[s][e] != "hdr_id") continue;
      r.addr = 16'(link_err_reg(lanes.first_link(s), ErrId));
      r.access = grid + CountLinkErrAt;
      r.what = $sformatf("LINK_ERR id of link %0d", lanes.first_link(s));
      plan.push_back(r);
    end
    plan.sort() with (item.access);
    n = 0;
    foreach (plan[i]) begin
      if (plan[i].access - ((plan[i].lane < 0) ? 1 : 2) < cycle + 2) continue;
      if (plan[i].lane < 0)
        counter_read_at(-1, plan[i].addr, plan[i].access - n % 2, {plan[i].what, $sformatf(
                        ", count due in cycle %0d", plan[i].access)});
      else counter_edge(plan[i].lane, plan[i].addr[11:0], plan[i].access, n, plan[i].what);
      n++;
    end

    drain();
    check_edge_reads();
    check_instance_counters(1);
    if (sb.chip_counter(RegTmErrors) != lanes.tm_stray)
      $fatal(1, "scoreboard TM_ERRORS image %0d after %0d stray headers", sb.chip_counter(RegTmErrors),
             lanes.tm_stray);
    check_chip_counter(RegTmErrors, "TM_ERRORS");
    apb_check(RegSubstituted, 0, '1, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
    check_chip_counter(RegDiscarded, "DISCARDED");
    $display("DISCARDED reads %0d after %0d stray packets", sb.chip_counter(RegDiscarded), lanes.tm_stray);

    irq_expected = (lanes.tm_stray != 0) ? 32'h100 : 32'h0;
    for (int i = 0; i < NLanes; i++) if (sb.lane_flagged[i] != 0) irq_expected[i] = 1;
    apb_check(RegIrqStatus, irq_expected, 32'hFFF, "IRQ_STATUS");
    if (irq) $fatal(1, "irq high with IRQ_MASK zero");
    apb_write(RegIrqMask, 32'hFFF);
    ticks(2);
    if (irq != (irq_expected != 0))
      $fatal(1, "irq %0d with IRQ_STATUS %03h unmasked", irq, irq_expected);
    apb_write(RegIrqStatus, irq_expected);
    apb_check(RegIrqStatus, 0, 32'hFFF, "IRQ_STATUS after clearing");
    ticks(2);
    if (irq) $fatal(1, "irq high after IRQ_STATUS was cleared");
  endtask

  // Mode 5: soft reset released in every cycle of a header window and the cycles around it
  task automatic run_soft_window();
    int lane;
    longint grid;
    brm_chip_expect window_event[int];
    bit used[NLanes];
    start_traffic(n_events);
    ticks(400);
    for (int k = -1; k <= HdrLast + 1; k++) begin
      lane = (k + 1) % NLanes;
      while (used[lane] && (sb.clean_left[lane] > 0 || sb.clean_seen[lane] < 10)) tick();
      used[lane] = 1;

      // Hold the instance over one event start, then release it at grid point + k
      soft_reset(lane, 1);
      grid = next_grid(lane, cycle + EventPeriod + 10);
      apb_write_at(grid + k, RegSoftReset, 32'h0);
      sb.soft_end(lane, access_next());
      sb.require_clean(lane, grid + EventPeriod, 10);
      while (cycle <= grid) tick();
      foreach (sb.queue[lane][i])
      if (sb.queue[lane][i].grid == grid) window_event[k] = sb.queue[lane][i];
      if (!window_event.exists(k)) $fatal(1, "no event at grid point %0d of lane %0d", grid, lane);
    end
    for (int s = 0; s < NLanes; s++)
      while (used[s] && (sb.clean_left[s] > 0 || sb.clean_seen[s] < 10)) tick();
    lanes.events_left = 0;
    drain();

    foreach (window_event[k])
      $display(
          "release at grid point %0d on lane %0d: window event %s, next 10 events unflagged",
          k,
          (k + 1) % NLanes,
          window_event[k].delivered ? "delivered" : "substituted"
      );
    for (int s = 0; s < NLanes; s++)
      if (sb.clean_seen[s] < 10)
        $fatal(1, "lane %0d: %0d clean events after the release", s, sb.clean_seen[s]);
    check_instance_counters(1);
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
    apb_check(RegTmErrors, skipped_headers, '1, "TM_ERRORS");
  endtask

  // Mode 6: soft reset written in the cycle of chosen output beats of an event
  task automatic run_soft_output();
    int offsets[$];
    int lane;
    brm_chip_expect target;
    brm_chip_expect cases[$];
    int first_cut;
    int middle_cut;
    int last_cut;
    longint first_null;
    offsets = '{-6, -5, -4, -3, -2, -1, 0, 1, 23, 41, 42, 43, 44, 45, 46, 47};
    start_traffic(n_events);
    ticks(400);

    // A write of the value SOFT_RESET holds, which times the later writes
    apb_write(RegSoftReset, 32'h0);
    foreach (offsets[n]) begin
      lane   = n % NLanes;
      target = null;
      while (target == null) begin
        foreach (sb.queue[lane][i]) begin
          if (target == null && !sb.queue[lane][i].must_subst &&
              sb.queue[lane][i].due() + offsets[n] >= cycle + 4)
            target = sb.queue[lane][i];
        end
        if (target == null) tick();
      end
      apb_write_at(target.due() + offsets[n], RegSoftReset, 32'(1 << lane));
      sb.soft_begin(lane, access_next());
      cases.push_back(target);

      // SUBSTITUTED read in the cycle its count lands or the one before
      first_null = sb.first_null_beat(lane);
      if (first_null < 0) $fatal(1, "soft reset at output beat %0d leaves no null beat", offsets[n]);
      counter_read_at(-1, RegSubstituted, first_null + n % 2, $sformatf(
                      "SUBSTITUTED, first null beat in cycle %0d", first_null));
      ticks(20);
      soft_reset(lane, 0);
    end
    lanes.events_left = 0;
    drain();

    first_cut  = 0;
    middle_cut = 0;
    last_cut   = 0;
    foreach (cases[n]) begin
      $display(
          "soft reset at output beat %0d on lane %0d: %s", offsets[n], n % NLanes,
          !cases[n].delivered ? "substituted" : (cases[n].cut_beat < 0) ? "all 48 beats delivered" : $sformatf
          ("null beats from beat %0d", cases[n].cut_beat));
      if (cases[n].cut_beat == 1) first_cut++;
      if (cases[n].cut_beat >= RegionBeats && cases[n].cut_beat < 2 * RegionBeats) middle_cut++;
      if (cases[n].cut_beat == OutBeats - 1) last_cut++;
    end
    if (first_cut == 0 || middle_cut == 0 || last_cut == 0)
      $fatal(
          1,
          "cuts after the first beat %0d, in the middle %0d, at the last beat %0d",
          first_cut,
          middle_cut,
          last_cut
      );
    if (sb.soft_sets_late == 0)
      $fatal(1, "none of %0d soft resets began in the four cycles before a delivered beat 47",
             sb.soft_sets);
    check_edge_reads();
    check_instance_counters(1);

    // Substituted and cut events count alike
    $display("%0d events substituted, %0d cut short", sb.events_subst, sb.events_cut);
    if (sb.chip_counter(RegSubstituted) != sb.events_subst + sb.events_cut)
      $fatal(1, "scoreboard SUBSTITUTED image %0d", sb.chip_counter(RegSubstituted));
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
  endtask

  // Mode 7: COMMIT while one instance is held in soft reset
  task automatic run_commit_soft();
    int victim;
    bit [31:0] value;
    victim = 2;
    start_traffic(n_events);
    ticks(500);
    apb_write(RegLinkCone, 32'd700);
    commit(0);

    soft_reset(victim, 1);
    ticks(30);

    // Inside the drain the instance in reset copies at once and the others wait
    apb_write(RegResThr + 16'd8, 32'd3);
    apb_write(RegMuonCone, 32'd900);
    sb.on_commit_req(cycle);
    apb_write(RegCommit, 32'h1);
    apb_check(RegCommit, 32'h1, 32'h1, "COMMIT inside the drain");
    for (int i = 0; i < NLanes; i++)
      apb_check(inst_reg(i, InstStatus), {30'h0, 1'b1, !sb.active_parity(i)}, 32'h3, $sformatf(
                "STATUS of instance %0d with the COMMIT pending", i), i == victim);
    wait_commit_clear(1);
    sb.on_commit_ack();
    commits_done++;

    // Shadow writes after the COMMIT cleared are no longer held
    apb_write(RegLinkCone, 32'd1500);
    if (apb.waits >= 4)
      $fatal(1, "LINK_CONE write after COMMIT cleared waited %0d cycles", apb.waits);
    apb_write(RegEpWindow, 32'h0000_3006);
    if (apb.waits >= 4)
      $fatal(1, "EP_WINDOW write after COMMIT cleared waited %0d cycles", apb.waits);
    check_status("after COMMIT cleared with one instance in soft reset");

    // A second COMMIT in the drain of the first, the instance still in reset
    commit(1);
    apb_write(RegResThr + 16'd20, 32'd120);
    if (apb.waits >= 4)
      $fatal(1, "RES_THR write after COMMIT cleared waited %0d cycles", apb.waits);
    ticks(200);

    soft_reset(victim, 0);
    sb.require_clean(victim, cycle, 10);
    check_status("after the soft reset");
    while (sb.clean_left[victim] > 0 || sb.clean_seen[victim] < 10) tick();
    lanes.events_left = 0;
    drain();
    check_instance_counters(1);
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
  endtask

  // Mode 8: each reset alone in mid-traffic, then an APB access and a header in the first cycle after it
  task automatic run_reset_first();
    int lane;
    longint grid;
    bit [31:0] value;
    bit slverr;
    int checked_lanes[$];
    checked_lanes = '{1, 4, 3};
    start_traffic(n_events);
    ticks(700);

    // rst_n: the access is served, the header is too early for the lock rule and is not taken
    lane = 1;
    grid = next_grid(lane, cycle + 40);
    while (cycle < grid - 31) tick();
    stage_rst_n = 0;
    while (cycle < grid - 1) tick();
    stage_rst_n = 1;
    apb.start(0, inst_reg(lane, InstEvents), 0, 0);
    apb_access(0, inst_reg(lane, InstEvents), 0, 0, value, slverr);
    if (release_cycle != grid || apb.setup_cycle != grid)
      $fatal(
          1,
          "rst_n released at %0d, access at %0d, header at %0d",
          release_cycle,
          apb.setup_cycle,
          grid
      );
    if (tready_at_release !== {LaneLinks{1'b1}})
      finding($sformatf("s_axis_link_tready %h in the first cycle after rst_n", tready_at_release));
    if (slverr || value != 0)
      finding($sformatf(
              "EVENTS of instance %0d in the first cycle after rst_n: %0d, PSLVERR %0d",
              lane,
              value,
              slverr
              ));
    if (skipped_headers != 1)
      finding($sformatf("%0d headers skipped after rst_n", skipped_headers));
    sb.require_clean(lane, grid + EventPeriod, 10);
    ticks(700);

    // s_apb_presetn: a write in the first cycle is kept, the header's event leaves as usual
    lane = 4;
    apb_write(RegIrqMask, 32'h0000_0400);
    apb_write(RegResThr + 16'd12, 32'd40);
    grid = next_grid(lane, cycle + 20);
    while (cycle < grid - 6) tick();
    stage_presetn = 0;
    while (cycle < grid - 1) tick();
    stage_presetn = 1;
    apb.start(1, RegResThr + 16'd20, 32'd33, 4'hF);
    apb_access(1, RegResThr + 16'd20, 32'd33, 4'hF, value, slverr);
    if (presetn_release_cycle != grid || apb.setup_cycle != grid)
      $fatal(
          1,
          "s_apb_presetn released at %0d, access at %0d, header at %0d",
          presetn_release_cycle,
          apb.setup_cycle,
          grid
      );
    if (slverr) finding("RES_THR write in the first cycle after s_apb_presetn: PSLVERR");
    sb.require_clean(lane, grid, 10);
    apb_check(RegResThr + 16'd20, 32'd33, '1,
              "RES_THR 5 written in the first cycle after s_apb_presetn");
    apb_check(RegResThr + 16'd12, 32'd20, '1, "RES_THR 3 after s_apb_presetn");
    apb_check(RegIrqMask, 32'h0, '1, "IRQ_MASK after s_apb_presetn");
    apb_check(RegIrqStatus, 32'h0, 32'hFFF, "IRQ_STATUS after s_apb_presetn");
    ticks(700);

    // Soft reset: the instance answers in the first cycle after the release, and the header's event leaves clean
    lane = 3;
    soft_reset(lane, 1);
    ticks(150);
    grid = next_grid(lane, cycle + 10);
    apb_write_at(grid - 1, RegSoftReset, 32'h0);
    sb.soft_end(lane, access_next());
    sb.require_clean(lane, grid, 10);
    apb.start(0, inst_reg(lane, InstEvents), 0, 0);
    apb_access(0, inst_reg(lane, InstEvents), 0, 0, value, slverr);
    if (apb.setup_cycle != grid)
      $fatal(1, "access after the soft reset set up at %0d, header at %0d", apb.setup_cycle, grid);
    if (slverr || value != 0)
      finding($sformatf(
              "EVENTS of instance %0d in the first cycle after its soft reset: %0d, PSLVERR %0d",
              lane,
              value,
              slverr
              ));

    foreach (checked_lanes[n])
      while (sb.clean_left[checked_lanes[n]] > 0 || sb.clean_seen[checked_lanes[n]] < 10) tick();
    lanes.events_left = 0;
    drain();
    check_instance_counters(1);
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
    apb_check(RegTmErrors, skipped_headers, '1, "TM_ERRORS");
  endtask

  // Spy and playback memory

  // Arm just after a start, so the refusals with the spy armed end before the
  // next start and those while it is busy end inside its window
  localparam int SpyArmPhase = 8;

  function automatic bit [15:0] spy_reg(int inst, bit [11:0] offset);
    return inst_reg(inst, offset);
  endfunction

  task automatic spy_command(int inst, bit [31:0] command, bit expect_slverr, string what);
    bit [31:0] unused;
    bit slverr;
    apb_access(1, spy_reg(inst, InstSpyCtrl), command, 4'hF, unused, slverr);
    if (slverr != expect_slverr)
      $fatal(
          1,
          "SPY_CTRL %08h (%s) at cycle %0d: PSLVERR %0d, expected %0d",
          command,
          what,
          cycle,
          slverr,
          expect_slverr
      );
    reg_checks++;
  endtask

  task automatic spy_window(int inst, int row, int word, bit write, bit [31:0] wdata,
                            bit [3:0] strb, bit expect_slverr, output bit [31:0] rdata);
    bit slverr;
    apb_write(spy_reg(inst, InstSpyAddr), {18'h0, 6'(row), 2'h0, 6'(word)});
    apb_access(write, spy_reg(inst, InstSpyData), wdata, strb, rdata, slverr);
    if (slverr != expect_slverr)
      $fatal(
          1,
          "SPY_DATA %s of row %0d word %0d at cycle %0d: PSLVERR %0d, expected %0d",
          write ? "write" : "read",
          row,
          word,
          cycle,
          slverr,
          expect_slverr
      );
    if (!write && !slverr && apb.waits < 2)
      $fatal(1, "SPY_DATA read completed after %0d wait states", apb.waits);
    if (!write && slverr && rdata != 0)
      $fatal(1, "refused SPY_DATA read of row %0d word %0d returned %08h", row, word, rdata);
    reg_checks++;
  endtask

  task automatic spy_expect_word(int inst, int row, int word, bit [31:0] expected, string what);
    bit [31:0] value;
    spy_window(inst, row, word, 0, 0, 0, 0, value);
    if (value != expected)
      $fatal(
          1,
          "spy memory row %0d word %0d (%s): expected %08h, read %08h",
          row,
          word,
          what,
          expected,
          value
      );
  endtask

  // Poll SPY_STATUS until the spy is idle again
  task automatic spy_wait_idle(int inst, bit expect_done, string what);
    bit [31:0] value;
    longint t0;
    t0 = cycle;
    do begin
      apb_read(spy_reg(inst, InstSpyStatus), value);
      if (cycle - t0 > 20 * EventPeriod)
        $fatal(1, "spy of instance %0d still busy (%s)", inst, what);
    end while (value[2:0] != SpyIdle);
    if (value[SpyDone] != expect_done)
      $fatal(1, "SPY_STATUS %08h after %s: done bit expected %0d", value, what, expect_done);
  endtask

  task automatic spy_wait_state(int inst, int state, string what);
    bit [31:0] value;
    longint t0;
    t0 = cycle;
    do begin
      apb_read(spy_reg(inst, InstSpyStatus), value);
      if (cycle - t0 > 4 * EventPeriod)
        $fatal(1, "spy of instance %0d never reached state %0d (%s)", inst, state, what);
    end while (value[2:0] != state);
  endtask

  // Refused accesses while the spy is armed, with their lack of effect
  task automatic spy_refusals(int inst, string when);
    bit [31:0] value;
    bit slverr;
    spy_window(inst, SpyRows - 1, 5, 0, 0, 0, 1, value);
    spy_window(inst, SpyRows - 1, 5, 1, 32'hDEAD_BEEF, 4'hF, 1, value);
    spy_command(inst, SpyCapture, 1, {"CAPTURE ", when});
    spy_command(inst, SpyPlay | (32'd2 << SpyCountLsb), 1, {"PLAY ", when});
    spy_command(inst, SpyClear, 1, {"CLEAR ", when});
    apb_check(spy_reg(inst, InstSpyRecordedId), 0, 0, {"RECORDED_ID read ", when}, 0);
    apb_access(1, spy_reg(inst, InstSpyRecordedId), 32'h1234_5678, 4'hF, value, slverr);
    if (!slverr) $fatal(1, "RECORDED_ID write %s completed without PSLVERR", when);
  endtask

  // Refused commands and memory access once the spy is busy. The state read
  // at the end shows that every refusal met that state.
  task automatic spy_busy_refusals(int inst, int state, string when);
    bit [31:0] value;
    spy_wait_state(inst, state, when);
    spy_command(inst, SpyCapture, 1, {"CAPTURE ", when});
    spy_command(inst, SpyPlay | (32'd1 << SpyCountLsb), 1, {"PLAY ", when});
    spy_window(inst, 3, 7, 0, 0, 0, 1, value);
    spy_window(inst, 3, 7, 1, 32'hFEED_0000, 4'hF, 1, value);
    apb_check(spy_reg(inst, InstSpyStatus), state, 32'h7, {"SPY_STATUS after the refusals ", when});
  endtask

  // Capture the next event of an instance and read its rows back
  task automatic spy_capture(int inst, output brm_event ev);
    wait_phase(inst, SpyArmPhase);
    sb.arm_capture(inst, cycle);
    spy_command(inst, SpyCapture, 0, "capture");
    apb_check(spy_reg(inst, InstSpyStatus), SpyCapArmed, 32'h1FF, "SPY_STATUS with capture armed");
    spy_refusals(inst, "with capture armed");
    spy_busy_refusals(inst, SpyCapturing, "while capturing");
    spy_wait_idle(inst, 1, "capture");
    ev = sb.captured[inst];
    if (ev == null) $fatal(1, "capture finished but no event was seen on lane %0d", inst);
    apb_check(spy_reg(inst, InstSpyRecordedId), ev.start_id, '1, "RECORDED_ID after capture");

    for (int row = 0; row < SpyWindow; row++) begin
      if (row > EvtLast + 2 && row < SpyWindow - 2) continue;
      spy_expect_word(inst, row, SpyValidWord, spy_word(ev, row, SpyValidWord), "TVALID");
      spy_expect_word(inst, row, SpyLastWord, spy_word(ev, row, SpyLastWord), "TLAST");
    end
    for (int row = 0; row <= EvtLast; row += 3)
      for (int w = 0; w < 2 * NLinks; w++)
        spy_expect_word(inst, row, w, spy_word(ev, row, w), "TDATA");
    for (int w = SpySpareWord; w < SpyRowWords; w++)
      spy_expect_word(inst, 1, w, 0, "spare word after a capture");
  endtask

  // Replace the next count events of an instance with the stored window
  task automatic spy_play(int inst, brm_event source, bit [31:0] recorded_id, int count);
    bit [31:0] value;
    bit [31:0] last_left;
    int register_waits;
    wait_phase(inst, SpyArmPhase);
    apb_write(spy_reg(inst, InstSpyAddr), 32'h0);
    register_waits = apb.waits;
    sb.arm_play(inst, cycle, source, recorded_id, count);
    spy_command(inst, SpyPlay | (32'(count) << SpyCountLsb), 0, "playback");
    if (apb.waits != register_waits + SpyPlayWaits)
      $fatal(1, "PLAY write took %0d wait states, a register write %0d", apb.waits, register_waits);
    apb_check(spy_reg(inst, InstSpyPlayLeft), count, '1, "PLAY_LEFT after arming");
    apb_check(spy_reg(inst, InstSpyStatus), SpyPlayArmed, 32'h1FF,
              "SPY_STATUS with playback armed");
    spy_refusals(inst, "with playback armed");
    spy_busy_refusals(inst, SpyPlaying, "while playing");

    last_left = count;
    do begin
      apb_read(spy_reg(inst, InstSpyPlayLeft), value);
      if (value > last_left) $fatal(1, "PLAY_LEFT went up from %0d to %0d", last_left, value);
      last_left = value;
      apb_read(spy_reg(inst, InstSpyStatus), value);
    end while (value[2:0] != SpyIdle);
    if (!value[SpyDone]) $fatal(1, "SPY_STATUS %08h after playback: done bit clear", value);
    apb_check(spy_reg(inst, InstSpyPlayLeft), 0, '1, "PLAY_LEFT after playback");
    check_counter(inst, InstSpyDiscarded, "SPY_DISCARDED after playback");
    apb_check(spy_reg(inst, InstSpyRecordedId), recorded_id, '1, "RECORDED_ID after playback");
    if (sb.play_left[inst] != 0)
      $fatal(1, "playback done with %0d events not seen", sb.play_left[inst]);
  endtask

  // A small event with three linked objects, written word by word
  function automatic brm_event spy_crafted(int inst, bit [31:0] id);
    brm_event ev;
    beat_t b;
    bit [63:0] words[NObjLinks][$];
    bit [31:0] crc;
    gobj_t o;
    ev = new(0, id, 3'(inst), 0, 0);
    ev.kind = "written over APB";
    o = '{kind: KindTrk, pt: 160, eta: 20, phi: -650, z0: 3, charge: 1, em: 0};
    words[0].push_back(object_word(o));
    o = '{kind: KindTrk, pt: 90, eta: -300, phi: 100, z0: -7, charge: 0, em: 0};
    words[0].push_back(object_word(o));
    o = '{kind: KindClu, pt: 250, eta: 24, phi: -646, z0: 0, charge: 0, em: 0};
    words[NTrk+2].push_back(object_word(o));
    o = '{kind: KindMu, pt: 40, eta: 400, phi: 500, z0: 0, charge: 1, em: 0};
    words[NTrk+NClu+1].push_back(object_word(o));
    for (int k = 0; k < NObjLinks; k++) begin
      crc = crc32_word(`BRM_CRC32_INIT, header_word(id, 3'(inst)));
      b.t = k % 3;
      b.data = header_word(id, 3'(inst));
      b.last = 0;
      ev.beats[k].push_back(b);
      foreach (words[k][i]) begin
        crc = crc32_word(crc, words[k][i]);
        b.t++;
        b.data = words[k][i];
        ev.beats[k].push_back(b);
      end
      b.t++;
      b.data = trailer_word(crc);
      b.last = 1;
      ev.beats[k].push_back(b);
    end
    b.t = 9;
    b.data = vertex_word(-4, 1, id);
    b.last = 1;
    ev.beats[VtxLink].push_back(b);
    return ev;
  endfunction

  task automatic spy_write_event(int inst, brm_event ev);
    bit [31:0] value;
    bit [31:0] w;
    spy_command(inst, SpyClear, 0, "clear");
    apb_check(spy_reg(inst, InstSpyStatus), SpyClearing, 32'h1FF, "SPY_STATUS while clearing");
    spy_busy_refusals(inst, SpyClearing, "while clearing");
    spy_wait_idle(inst, 1, "clear");
    spy_expect_word(inst, SpyRows - 1, 5, 0, "software row after CLEAR");

    for (int row = 0; row < 12; row++)
      for (int word = 0; word < SpyRowWords; word++) begin
        w = spy_word(ev, row, word);
        if (w == 0) continue;
        // Half-word strobes exercise the read-modify-write
        if (word % 5 == 0) begin
          spy_window(inst, row, word, 1, w, 4'h3, 0, value);
          spy_window(inst, row, word, 1, w, 4'hC, 0, value);
        end else begin
          spy_window(inst, row, word, 1, w, 4'hF, 0, value);
        end
      end
    for (int row = 0; row < 12; row++)
      for (int word = 0; word < SpyRowWords; word++)
        if (spy_word(ev, row, word) != 0 || (word + row) % 7 == 0)
          spy_expect_word(inst, row, word, spy_word(ev, row, word), "written event");
    apb_write(spy_reg(inst, InstSpyRecordedId), ev.start_id);
    apb_check(spy_reg(inst, InstSpyRecordedId), ev.start_id, '1, "RECORDED_ID written");
  endtask

  // Every spy register reads zero after a reset of the instance
  task automatic spy_check_reset_values(int inst, string when);
    apb_check(spy_reg(inst, InstSpyStatus), 0, '1, {"SPY_STATUS ", when});
    apb_check(spy_reg(inst, InstSpyRecordedId), 0, '1, {"RECORDED_ID ", when});
    apb_check(spy_reg(inst, InstSpyPlayLeft), 0, '1, {"PLAY_LEFT ", when});
    apb_check(spy_reg(inst, InstSpyDiscarded), 0, '1, {"SPY_DISCARDED ", when});
    apb_check(spy_reg(inst, InstSpyAddr), 0, '1, {"SPY_ADDR ", when});
  endtask

  // Mode 9: capture, playback of one and three events, a written event, STOP
  task automatic run_spy();
    bit [31:0] value;
    brm_event captured;
    brm_event crafted;
    int inst;
    inst = 2;
    start_traffic(n_events);
    ticks(400);

    // Idle accesses
    spy_check_reset_values(inst, "after reset");
    apb_write(spy_reg(inst, InstSpyAddr), 32'hFFFF_FFFF);
    apb_check(spy_reg(inst, InstSpyAddr), 32'h0000_3F3F, '1, "SPY_ADDR fields");
    apb_check(spy_reg(inst, InstSpyData + 12'h4), 0, 0, "unmapped spy word", 1);
    spy_window(inst, 0, SpyRowWords, 0, 0, 0, 1, value);
    spy_window(inst, 5, 63, 1, 32'h1111_2222, 4'hF, 1, value);
    spy_window(inst, SpyRows - 1, 5, 1, 32'h0BAD_F00D, 4'hF, 0, value);
    spy_expect_word(inst, SpyRows - 1, 5, 32'h0BAD_F00D, "software row");
    spy_command(inst, SpyPlay, 1, "PLAY with a count of zero");
    spy_command(inst, SpyCapture | SpyClear, 1, "two commands at once");
    spy_command(inst, SpyStop, 0, "STOP while idle");
    spy_command(inst, 32'd3 << SpyCountLsb, 0, "no command bit");
    apb_check(spy_reg(inst, InstSpyStatus), 0, '1,
              "SPY_STATUS after the refused and empty commands");
    apb_check(spy_reg(inst, InstSpyPlayLeft), 0, '1,
              "PLAY_LEFT after the refused and empty commands");

    // Capture, then play it once and three times
    spy_capture(inst, captured);
    spy_expect_word(inst, SpyRows - 1, 5, 32'h0BAD_F00D, "software row after the capture");
    spy_play(inst, captured, captured.start_id, 1);
    ticks(200);
    spy_play(inst, captured, captured.start_id, 3);
    ticks(200);

    // STOP with capture armed, then during a long playback
    wait_phase(inst, 30);
    spy_command(inst, SpyCapture, 0, "capture before STOP");
    spy_command(inst, SpyStop, 0, "STOP with capture armed");
    apb_check(spy_reg(inst, InstSpyStatus), 0, '1, "SPY_STATUS after STOP");
    apb_check(spy_reg(inst, InstSpyRecordedId), captured.start_id, '1, "RECORDED_ID after STOP");
    wait_phase(inst, 30);
    sb.arm_play(inst, cycle, captured, captured.start_id, 1);
    spy_command(inst, SpyPlay | (32'd9 << SpyCountLsb), 0, "playback of nine");
    do apb_read(spy_reg(inst, InstSpyPlayLeft), value); while (value == 9);
    spy_command(inst, SpyStop, 0, "STOP during playback");
    spy_wait_idle(inst, 1, "STOP during playback");
    apb_check(spy_reg(inst, InstSpyPlayLeft), 0, '1, "PLAY_LEFT after STOP");
    check_counter(inst, InstSpyDiscarded, "SPY_DISCARDED after STOP");
    ticks(200);

    // An event written over APB and played
    crafted = spy_crafted(inst, 32'h00C0_FFE0 | 32'(inst));
    spy_write_event(inst, crafted);
    spy_play(inst, crafted, crafted.start_id, 1);

    // The traffic was sized generously, so it stops here
    ticks(200);
    lanes.events_left = 0;
    drain();
    if (sb.events_played != 6) $fatal(1, "%0d played events checked, expected 6", sb.events_played);
    apb_check(RegSubstituted, 0, '1, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
    apb_check(RegTmErrors, 0, '1, "TM_ERRORS");
    apb_check(RegDiscarded, 0, '1, "DISCARDED");
    check_instance_counters(0);
    $display("spy: %0d played events checked, %0d live words discarded", sb.events_played,
             sb.counter_value(inst, InstSpyDiscarded));
  endtask

  // Mode 10: rst_n during a capture and a memory write, soft reset during a playback
  task automatic run_spy_reset();
    bit [31:0] value;
    bit [31:0] mark;
    bit slverr;
    brm_event captured;
    brm_event cut;
    longint reset_cycle;
    longint soft_end_cycle;
    int reset_row;
    int inst;
    inst = 4;
    mark = 32'hA5A5_0000;
    start_traffic(n_events);
    ticks(400);

    // A capture never writes the spare word with anything but zero, so a
    // mark in it shows which rows the cut capture reached
    for (int row = 0; row < SpyWindow; row++)
      spy_window(inst, row, SpySpareWord, 1, mark | 32'(row), 4'hF, 0, value);

    // rst_n in the middle of a capture window
    wait_phase(inst, 30);
    sb.arm_capture(inst, cycle);
    spy_command(inst, SpyCapture, 0, "capture before rst_n");
    spy_wait_state(inst, SpyCapturing, "capture before rst_n");
    ticks(10);
    stage_rst_n = 0;
    tick();
    reset_cycle = cycle;
    cut = sb.captured[inst];
    sb.spy_reset(inst);
    if (cut == null) $fatal(1, "no event was captured before rst_n");
    apb_check(spy_reg(inst, InstSpyStatus), 0, 0, "SPY_STATUS while rst_n is low", 1);
    apb_check(spy_reg(inst, InstSpyData), 0, 0, "SPY_DATA while rst_n is low", 1);
    ticks(12);
    stage_rst_n = 1;
    apb.start(0, spy_reg(inst, InstSpyStatus), 0, 0);
    apb_check(spy_reg(inst, InstSpyStatus), 0, '1, "SPY_STATUS in the first cycle after rst_n");
    if (apb.setup_cycle != release_cycle)
      $fatal(
          1,
          "access after rst_n set up at cycle %0d, release at %0d",
          apb.setup_cycle,
          release_cycle
      );
    spy_check_reset_values(inst, "after rst_n");

    // The rows written before rst_n hold the new event, the later rows their
    // old contents. We leave out three rows either side for the pipeline.
    reset_row = int'(reset_cycle - (cut.start_cycle + DistStages));
    if (reset_row < 8 || reset_row > SpyWindow - 8)
      $fatal(1, "rst_n met the capture at row %0d", reset_row);
    for (int row = 0; row < SpyWindow; row++) begin
      if (row < reset_row - 3) begin
        spy_expect_word(inst, row, SpySpareWord, 0, "spare word before the cut");
        spy_expect_word(inst, row, SpyValidWord, spy_word(cut, row, SpyValidWord),
                        "TVALID before the cut");
      end else if (row > reset_row + 3) begin
        spy_expect_word(inst, row, SpySpareWord, mark | 32'(row), "spare word after the cut");
      end
    end
    $display("spy reset: rst_n met the capture at row %0d", reset_row);
    ticks(300);

    // rst_n during the wait states of a SPY_DATA write
    spy_window(inst, SpyRows - 2, 3, 1, 32'h0, 4'hF, 0, value);
    apb.start(1, spy_reg(inst, InstSpyData), 32'h5EED_0001, 4'hF);
    ticks(2);
    if (apb.done) $fatal(1, "SPY_DATA write finished before rst_n");
    stage_rst_n = 0;
    do tick(); while (!apb.done);
    sb.spy_reset(inst);
    if (!apb.slverr) $fatal(1, "SPY_DATA write cut by rst_n completed without PSLVERR");
    reg_checks++;
    ticks(12);
    stage_rst_n = 1;
    ticks(2);
    spy_window(inst, SpyRows - 2, 3, 0, 0, 0, 0, value);
    if (value != 0 && value != 32'h5EED_0001)
      $fatal(1, "SPY_DATA write cut by rst_n left %08h in the memory", value);
    $display("spy reset: the SPY_DATA write cut by rst_n %s the memory",
             (value == 0) ? "did not reach" : "reached");
    ticks(300);

    // rst_n while a PLAY write waits for its rows
    wait_phase(inst, SpyArmPhase);
    apb.start(1, spy_reg(inst, InstSpyCtrl), SpyPlay | (32'd2 << SpyCountLsb), 4'hF);
    ticks(4);
    if (apb.done) $fatal(1, "PLAY write finished before rst_n");
    stage_rst_n = 0;
    do tick(); while (!apb.done);
    if (!apb.slverr) $fatal(1, "PLAY write cut by rst_n completed without PSLVERR");
    reg_checks++;
    ticks(12);
    stage_rst_n = 1;
    ticks(2);
    spy_check_reset_values(inst, "after a PLAY write cut by rst_n");
    ticks(300);

    // The spy works again: capture and play one event
    spy_capture(inst, captured);
    spy_play(inst, captured, captured.start_id, 1);
    ticks(200);

    // Soft reset in the first played event of three
    wait_phase(inst, 30);
    sb.arm_play(inst, cycle, captured, captured.start_id, 3);
    spy_command(inst, SpyPlay | (32'd3 << SpyCountLsb), 0, "playback before soft reset");
    spy_wait_state(inst, SpyPlaying, "playback before soft reset");
    ticks($urandom_range(EventPeriod / 3, 0));
    apb_write(RegSoftReset, 32'(1 << inst));
    sb.soft_begin(inst, access_next());
    sb.spy_reset(inst);
    apb_check(spy_reg(inst, InstSpyStatus), 0, 0, "SPY_STATUS in soft reset", 1);
    spy_command(inst, SpyStop, 1, "STOP in soft reset");
    apb_check(spy_reg(inst, InstSpyData), 0, 0, "SPY_DATA in soft reset", 1);
    ticks(250 + $urandom_range(EventPeriod - 1, 0));
    apb_write(RegSoftReset, 32'h0);
    soft_end_cycle = apb.end_cycle;
    sb.soft_end(inst, access_next());
    apb.start(0, spy_reg(inst, InstSpyStatus), 0, 0);
    apb_check(spy_reg(inst, InstSpyStatus), 0, '1,
              "SPY_STATUS in the first cycle after the soft reset");
    if (apb.setup_cycle != soft_end_cycle + 1)
      $fatal(
          1,
          "access after the soft reset set up at cycle %0d, write ended at %0d",
          apb.setup_cycle,
          soft_end_cycle
      );
    spy_check_reset_values(inst, "after the soft reset");
    ticks(400);

    // Playback leaves the memory as it was, so the captured event plays again
    apb_write(spy_reg(inst, InstSpyRecordedId), captured.start_id);
    spy_play(inst, captured, captured.start_id, 1);

    ticks(200);
    lanes.events_left = 0;
    drain();
    if (sb.events_subst == 0) $fatal(1, "soft reset produced no substituted event");
    if (sb.events_played != 2) $fatal(1, "%0d played events checked, expected 2", sb.events_played);

    // An event that the soft reset cuts short in its output window counts too
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
    check_instance_counters(1);
    $display("spy reset: %0d played events checked, %0d substituted", sb.events_played,
             sb.events_subst);
  endtask

  // Mode 11: instances held in soft reset under traffic, released by s_apb_presetn
  localparam int SoftRepeats = 8;

  // Interrupt edges. Each round takes every kind once at each offset from a
  // landing, in an order drawn from the seed.
  localparam int EdgeRounds = 2;
  localparam int EdgeRead = 0;
  localparam int EdgeClear = 1;
  localparam int EdgeSoft = 2;
  localparam int EdgeFall = 3;
  localparam int EdgeRise = 4;
  localparam int EdgeKinds = 5;

  // Counter whose landing the edges meet
  localparam int EdgeOnFlagged = 0;
  localparam int EdgeOnTmErrors = 1;

  // The lane's second event not yet generated gets a CRC error, so its
  // instance flags it. Returns the cycle in which FLAGGED takes the count.
  function automatic longint flag_event(int lane);
    int e;
    e = lanes.generated[lane] + 1;
    lanes.inject[lane][e] = "crc";
    return lanes.grid_base[lane] + EventPeriod * e + CountFlaggedAt;
  endfunction

  // The same event gets a stray header after its window instead. Returns the
  // cycle in which TM_ERRORS takes the count. The header and its trailer are
  // discarded words of two cycles.
  function automatic longint stray_event(int lane);
    int e;
    longint stray;
    e = lanes.generated[lane] + 1;
    lanes.inject[lane][e] = "tm_stray";
    stray = lanes.grid_base[lane] + EventPeriod * e + StrayAt;
    sb.chip_counts.add(RegTmErrors, stray + CountTmErrorsAt, stray, 1);
    sb.chip_counts.add(RegDiscarded, stray + CountDiscardedAt, stray, 1);
    sb.chip_counts.add(RegDiscarded, stray + 1 + CountDiscardedAt, stray + 1, 1);
    return stray + CountTmErrorsAt;
  endfunction

  // Every bit cleared about 30 cycles before a landing, so its bit rises there
  task automatic irq_clear_before(longint landing);
    while (cycle < landing - 30) tick();
    apb_write(RegIrqStatus, 32'hFFF);
  endtask

  task automatic irq_read_at(longint access);
    bit [31:0] value;
    bit slverr;
    if (access < cycle + 2) $fatal(1, "IRQ_STATUS read planned for cycle %0d, now %0d", access, cycle);
    while (cycle < access - 2) tick();
    apb.start(0, RegIrqStatus, 0, 0);
    apb_access(0, RegIrqStatus, 0, 0, value, slverr);
    if (slverr || apb.setup_cycle + 1 != access)
      $fatal(1, "IRQ_STATUS read: access phase at %0d, planned %0d, PSLVERR %0d", apb.setup_cycle + 1,
             access, slverr);
  endtask

  // s_apb_presetn low for length cycles from cycle low, then a read set up
  // in the first cycle after it
  task automatic presetn_pulse(longint low, int length, bit [15:0] addr, output bit [31:0] value,
                               output bit slverr);
    if (low < cycle + 2 || apb.busy()) $fatal(1, "s_apb_presetn planned for cycle %0d, now %0d", low, cycle);
    while (cycle < low - 1) tick();
    stage_presetn = 0;
    ticks(length);
    stage_presetn = 1;
    apb.start(0, addr, 0, 0);
    apb_access(0, addr, 0, 0, value, slverr);
    if (presetn_release_cycle != low + length || apb.setup_cycle != presetn_release_cycle)
      $fatal(1, "s_apb_presetn planned low from %0d for %0d cycles, released at %0d, access set up at %0d",
             low, length, presetn_release_cycle, apb.setup_cycle);
  endtask

  // One interrupt edge. The offset is the cycle of the edge less the landing
  // of a FLAGGED count. The edge is the access phase of a read, the first
  // cycle cleared by a W1C write, the first cycle in which a soft reset reads
  // the counters as zero, or the fall or rise of s_apb_presetn.
  task automatic irq_edge(int kind, int offset, int held, int source = EdgeOnFlagged);
    int lane;
    int length;
    longint landing;
    longint low;
    bit [31:0] value;
    bit slverr;
    if (lanes.events_left < 4 * NLanes) $fatal(1, "traffic ran out before the interrupt edges");
    lane = (kind == EdgeSoft) ? held : $urandom_range(NLanes - 1, 0);
    landing = (source == EdgeOnTmErrors) ? stray_event(lane) : flag_event(lane);
    case (kind)
      EdgeRead: begin
        irq_clear_before(landing);
        irq_read_at(landing + offset);
        if (source == EdgeOnTmErrors)
          counter_read_at(-1, RegTmErrors, landing + offset + 3, $sformatf(
                          "TM_ERRORS after an IRQ_STATUS read at %0d from its landing in cycle %0d", offset,
                          landing));
      end
      EdgeClear: begin
        irq_clear_before(landing);
        apb_write_at(landing + offset - 1 + write_waits, RegIrqStatus, 32'hFFF);
        ticks(2);
        apb_read(RegIrqStatus, value);
      end
      EdgeSoft: begin
        irq_clear_before(landing);
        apb_write_at(landing + offset - 3 + write_waits, RegSoftReset, 32'(1 << lane));
        sb.soft_begin(lane, access_next());
        ticks(4);
        apb_read(RegIrqStatus, value);
        ticks($urandom_range(120, 10));
        soft_reset(lane, 0);
      end
      default: begin
        // A rise one cycle after the landing needs it in a low cycle after the first
        length = $urandom_range(3, (kind == EdgeRise && offset > 0) ? 2 : 1);
        low = (kind == EdgeFall) ? landing + offset : landing + offset - length;
        irq_clear_before((low < landing) ? low : landing);
        presetn_pulse(low, length, RegIrqStatus, value, slverr);
        if (slverr) finding($sformatf("IRQ_STATUS read in the first cycle after s_apb_presetn at %0d: PSLVERR", low));
        apb_check(RegIrqMask, 0, '1, "IRQ_MASK after s_apb_presetn");
        apb_check(RegSoftReset, 0, '1, "SOFT_RESET after s_apb_presetn");
        apb_write(RegIrqMask, 32'hFFF);
        ticks(2);
        apb_read(RegIrqStatus, value);
      end
    endcase
  endtask

  // Edges of each kind met by each landing of a bit that was clear in the
  // cycle before, at offsets -1, 0 and +1. A rise counts only for a landing
  // after the first low cycle. With only_bit set, the landings of that bit
  // alone are counted.
  function automatic void count_irq_edges(ref int hits[EdgeKinds][3], input int only_bit = -1);
    longint landing;
    longint offset;
    int soft_hits[3];
    for (int b = 0; b < IrqWidth; b++)
    foreach (sb.irq.sets[b][i]) begin
      if (only_bit >= 0 && b != only_bit) continue;
      landing = sb.irq.sets[b][i];
      if (sb.irq.status(b, landing - 1)) continue;
      foreach (sb.irq.low_from[n]) begin
        offset = sb.irq.low_from[n] - landing;
        if (offset >= -1 && offset <= 1) hits[EdgeFall][offset+1]++;
        offset = sb.irq.high_from[n] - landing;
        if (sb.irq.high_from[n] >= 0 && landing > sb.irq.low_from[n] && offset >= -1 && offset <= 1)
          hits[EdgeRise][offset+1]++;
      end
      if (sb.irq.lost(landing)) continue;
      foreach (sb.irq.read_access[n]) begin
        offset = sb.irq.read_access[n] - landing;
        if (offset >= -1 && offset <= 1) hits[EdgeRead][offset+1]++;
      end
      foreach (sb.irq.write_access[n]) begin
        offset = sb.irq.write_access[n] + 1 - landing;
        if (sb.irq.write_bits[n][b] && offset >= -1 && offset <= 1) hits[EdgeClear][offset+1]++;
      end
    end
    if (only_bit == IrqTmError) tm_soft_edges(soft_hits);
    else sb.soft_edges(soft_hits);
    hits[EdgeSoft] = soft_hits;
  endfunction

  // SOFT_RESET sets by access phase + 3 less a TM_ERRORS landing, as
  // soft_edges counts them for FLAGGED. The chip counters ignore the soft
  // reset, so every such landing must still set bit 8.
  function automatic void tm_soft_edges(ref int hits[3]);
    longint landing;
    longint offset;
    foreach (sb.soft_set_access[n])
    foreach (sb.irq.sets[IrqTmError][i]) begin
      landing = sb.irq.sets[IrqTmError][i];
      offset = sb.soft_set_access[n] + 3 - landing;
      if (offset >= -1 && offset <= 1 && !sb.irq.status(IrqTmError, landing - 1)) hits[offset+1]++;
    end
  endfunction

  task automatic run_soft_apb_reset();
    int lane;
    int other;
    longint grid;
    longint low_cycle;
    brm_chip_expect target;
    bit [31:0] value;
    bit [31:0] irq_value;
    longint irq_before_access;
    int cut_beat;
    bit slverr;
    int plan[$];
    int j;
    int swap;
    lane  = 1;
    other = 4;
    start_traffic(n_events);
    ticks(500);

    // A committed configuration, which s_apb_presetn leaves active
    apb_write(RegLinkCone, 32'd800);
    apb_write(RegResThr + 16'd16, 32'd12);
    commit(0);
    apb_write(RegIrqMask, 32'h0000_0FFF);
    ticks(100);

    // Hold two instances. The write ends on a drawn beat of an event of the
    // first, which is cut short a few beats later.
    apb_write(RegSoftReset, 32'h0);
    cut_beat = $urandom_range(OutBeats - 6, 0);
    target = null;
    while (target == null) begin
      foreach (sb.queue[lane][i])
      if (target == null && !sb.queue[lane][i].must_subst && sb.queue[lane][i].due() + cut_beat >= cycle + 8)
        target = sb.queue[lane][i];
      if (target == null) tick();
    end
    apb_write_at(target.due() + cut_beat, RegSoftReset, 32'((1 << lane) | (1 << other)));
    sb.soft_begin(lane, access_next());
    sb.soft_begin(other, access_next());
    apb_check(RegSoftReset, 32'((1 << lane) | (1 << other)), '1, "SOFT_RESET while held");
    apb_check(inst_reg(lane, InstEvents), 0, 0, "EVENTS of an instance in soft reset", 1);
    ticks(200);

    // IRQ_STATUS before the reset holds commit done and the cut event
    apb_read(RegIrqStatus, irq_value);
    irq_before_access = apb.setup_cycle + 1;

    // s_apb_presetn low for three cycles from the cycle after a grid point of
    // the lane, so the event of that grid point is the first one delivered
    grid = next_grid(lane, cycle + 20);
    low_cycle = grid + 1;
    presetn_pulse(low_cycle, 3, inst_reg(lane, InstStatus), value, slverr);
    if (slverr || value[1:0] != {1'b0, sb.active_parity(lane)})
      finding($sformatf(
              "STATUS of instance %0d in the first cycle after s_apb_presetn: %08h, PSLVERR %0d",
              lane,
              value,
              slverr
              ));
    sb.require_clean(lane, grid, 10);
    sb.require_clean(other, low_cycle - 1, 10);
    reg_checks++;

    // The APB domain is back at its reset values, SOFT_RESET included
    apb_read(RegIrqStatus, irq_value);
    apb_check(RegSoftReset, 0, '1, "SOFT_RESET after s_apb_presetn");
    apb_check(RegIrqMask, 0, '1, "IRQ_MASK after s_apb_presetn");
    apb_check(RegLinkCone, 32'(`BRM_DEF_LINK_CONE), '1, "LINK_CONE after s_apb_presetn");
    check_status("after s_apb_presetn");
    while (sb.clean_left[lane] > 0 || sb.clean_seen[lane] < 10 ||
           sb.clean_left[other] > 0 || sb.clean_seen[other] < 10)
      tick();

    // SOFT_RESET still holds and releases by writes afterwards, on drawn
    // cycles. Each release is followed by delivered events before the next hold.
    for (int n = 0; n < SoftRepeats; n++) begin
      soft_reset(other, 1, n == 0);
      ticks($urandom_range(150, 20));
      soft_reset(other, 0);
      ticks(Latency + $urandom_range(EventPeriod, 0));
    end

    // Interrupt edges next to flagged events, with every bit unmasked
    apb_write(RegIrqMask, 32'h0000_0FFF);
    for (int round = 0; round < EdgeRounds; round++) begin
      plan.delete();
      for (int k = 0; k < 3 * EdgeKinds; k++) plan.push_back(k);
      for (int k = plan.size() - 1; k > 0; k--) begin
        j = $urandom_range(k, 0);
        swap = plan[k];
        plan[k] = plan[j];
        plan[j] = swap;
      end
      foreach (plan[k]) irq_edge(plan[k] / 3, plan[k] % 3 - 1, other);
    end
    ticks(100);

    lanes.events_left = 0;
    drain();
    if (sb.events_subst == 0 || sb.events_cut == 0)
      $fatal(1, "%0d events substituted and %0d cut short, expected both", sb.events_subst,
             sb.events_cut);
    if (sb.soft_sets_late == 0)
      $fatal(1, "none of %0d soft resets began in the four cycles before a delivered beat 47",
             sb.soft_sets);

    // The read before the reset must expect commit done and the cut event,
    // or the model saw neither
    sb.irq_collect();
    if (!sb.irq.status(IrqCommitDone, irq_before_access) || !sb.irq.status(IrqSubstituted, irq_before_access))
      $fatal(1, "model IRQ_STATUS %03h at cycle %0d, expected commit done and a substituted event",
             sb.irq.status_word(irq_before_access), irq_before_access);

    check_instance_counters(1);
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
    apb_check(RegTmErrors, skipped_headers, '1, "TM_ERRORS");
    apb_check(RegDiscarded, 0, '1, "DISCARDED");
    $display("soft reset released by s_apb_presetn: %0d events substituted, %0d cut short",
             sb.events_subst, sb.events_cut);
    edge_cases_required = 1;
  endtask

  // Mode 12: rst_n placed next to a landing of FLAGGED or TM_ERRORS

  // rst_n low for length cycles from cycle low
  task automatic rst_pulse(longint low, int length);
    if (low < cycle + 2 || apb.busy()) $fatal(1, "rst_n planned for cycle %0d, now %0d", low, cycle);
    while (cycle < low - 1) tick();
    stage_rst_n = 0;
    ticks(length);
    stage_rst_n = 1;
    tick();
    if (release_cycle != low + length)
      $fatal(1, "rst_n planned low from %0d for %0d cycles, released at %0d", low, length, release_cycle);
  endtask

  typedef struct {
    int source;
    int kind;
    int offset;
    int length;
    int lane;
    longint landing;
    longint low;
  } rst_case_t;
  rst_case_t rst_cases[$];
  bit [31:0] value_unused;

  // A release must not fall in cycles 1 to 7 of a header window, because the
  // headers of that event after it name an unlocked slot, which the model
  // does not follow. The lanes share their grid phase modulo 10, so a release
  // is clean in phases 8, 9 and 0 of that count.
  function automatic bit clean_release(longint first_high);
    return lanes.phase(0, first_high) % SlotSpacing > HdrLast || lanes.phase(0, first_high) % SlotSpacing == 0;
  endfunction

  // The offset of a fall is the first low cycle less the landing, and that of
  // a rise the first high cycle less the landing. The instance counters read
  // zero from the second low cycle on and the chip counters from the first,
  // so the falls reach two cycles further back for FLAGGED and one for
  // TM_ERRORS. A fall gets a pulse long enough for a clean release. A rise
  // next to a TM_ERRORS landing is two cycles long, so that the header of the
  // count is still in flight at the reset when the rise comes first, or one
  // cycle long when short is set.
  task automatic rst_edge(int source, int kind, int offset, bit short = 0);
    rst_case_t c;
    int lengths[$];
    c.source = source;
    c.kind = kind;
    c.offset = offset;
    c.lane = $urandom_range(NLanes - 1, 0);
    if (lanes.events_left < 4 * NLanes) $fatal(1, "traffic ran out before the rst_n edges");
    c.landing = (source == EdgeOnTmErrors) ? stray_event(c.lane) : flag_event(c.lane);
    if (kind == EdgeFall) begin
      c.low = c.landing + offset;
      for (int n = 2; n <= SlotSpacing + 2; n++) if (clean_release(c.low + n)) lengths.push_back(n);
      c.length = lengths[$urandom_range(lengths.size() - 1, 0)];
    end else begin
      c.length = short ? 1 : (source == EdgeOnTmErrors) ? 2 : $urandom_range(3, 2);
      c.low = c.landing + offset - c.length;
    end
    if (!clean_release(c.low + c.length))
      $fatal(1, "rst_n release at %0d is inside a header window", c.low + c.length);
    $display("rst_n %s at %0d from a %s landing of lane %0d in cycle %0d: low from %0d for %0d cycles",
             (kind == EdgeFall) ? "fall" : "rise", offset, (source == EdgeOnTmErrors) ? "TM_ERRORS" : "FLAGGED",
             c.lane, c.landing, c.low, c.length);
    irq_clear_before((c.low < c.landing) ? c.low : c.landing);
    rst_pulse(c.low, c.length);
    rst_cases.push_back(c);

    // Bits and counters once the reset is over, and the irq pin throughout
    ticks(3);
    apb_read(RegIrqStatus, value_unused);
    counter_read_at(-1, RegTmErrors, cycle + 3, $sformatf("TM_ERRORS after rst_n from %0d, count due in cycle %0d",
                    c.low, c.landing));
    if (source == EdgeOnFlagged)
      counter_read_at(c.lane, 16'(InstFlagged), cycle + 3, $sformatf(
                      "FLAGGED of instance %0d after rst_n from %0d, count due in cycle %0d", c.lane, c.low,
                      c.landing));
    counter_read_at(-1, RegOrderErrors, cycle + 3, $sformatf("ORDER_ERRORS after rst_n from %0d for %0d cycles",
                    c.low, c.length));
    ticks(150);
  endtask

  task automatic run_irq_rst(bit short);
    int plan[$];
    int j;
    int swap;
    start_traffic(n_events);
    ticks(400);
    apb_write(RegIrqMask, 32'h0000_0FFF);
    if (!short) begin
      for (int k = -3; k <= 1; k++) plan.push_back(100 * EdgeOnFlagged + 10 * EdgeFall + k + 3);
      plan.push_back(100 * EdgeOnFlagged + 10 * EdgeRise - 1 + 3);
      for (int k = -2; k <= 1; k++) plan.push_back(100 * EdgeOnTmErrors + 10 * EdgeFall + k + 3);
    end
    for (int k = -1; k <= 1; k++) plan.push_back(100 * EdgeOnTmErrors + 10 * EdgeRise + k + 3);
    for (int k = plan.size() - 1; k > 0; k--) begin
      j = $urandom_range(k, 0);
      swap = plan[k];
      plan[k] = plan[j];
      plan[j] = swap;
    end
    foreach (plan[k]) rst_edge(plan[k] / 100, (plan[k] / 10) % 10, plan[k] % 10 - 3, short);

    lanes.events_left = 0;
    drain();
    check_edge_reads();
    check_instance_counters(0);
    check_chip_counter(RegTmErrors, "TM_ERRORS");
    apb_check(RegSubstituted, 0, '1, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");

    // What the model expects of each case, judged by the reads and the pin
    sb.irq_collect();
    foreach (rst_cases[n]) begin
      rst_case_t c;
      int b;
      c = rst_cases[n];
      b = (c.source == EdgeOnTmErrors) ? IrqTmError : c.lane;
      $display("rst_n %s at %0d from a %s landing in cycle %0d (low %0d cycles): bit %0d %s",
               (c.kind == EdgeFall) ? "fall" : "rise", c.offset,
               (c.source == EdgeOnTmErrors) ? "TM_ERRORS" : "FLAGGED", c.landing, c.length, b,
               sb.irq.status(b, c.landing) ? "set" : "not set");
    end
  endtask

  // Mode 13: order errors from faults of one instance stream, seen by the collector
  localparam int FaultLate = 0;
  localparam int FaultFirstId = 1;
  localparam int FaultIdChange = 2;
  localparam int FaultGap = 3;
  localparam int FaultKinds = 4;
  localparam int FaultRounds = 2;
  localparam int IdChangeBeat = 17;
  localparam int GapBeat = 10;

  // One fault on the next event of the lane. The instance beat b is at the
  // collector inputs in cycle due + b - 2 and leaves in due + b.
  task automatic order_fault(int kind, int n);
    brm_chip_expect target;
    longint due;
    longint landing;
    string what;
    target = null;
    while (target == null) begin
      foreach (sb.queue[FaultLane][i])
      if (target == null && !sb.queue[FaultLane][i].must_subst && sb.queue[FaultLane][i].due() >= cycle + 40)
        target = sb.queue[FaultLane][i];
      if (target == null) tick();
    end
    due = target.due();
    fault_id = target.ev.start_id + 32'(NLanes);
    case (kind)
      FaultLate: begin
        // No stream valid on beat 0, all of them from beat 1 on
        fault_cycle.push_back(due - 2);
        fault_kind.push_back(FaultValid);
        target.must_subst = 1;
        landing = sb.count_order(due + 1);
        what = "output one cycle late";
      end
      FaultFirstId: begin
        fault_cycle.push_back(due - 2);
        fault_kind.push_back(FaultId);
        target.must_subst = 1;
        landing = sb.count_order(due);
        what = $sformatf("stream %0d with the next id on beat 0", FaultStream);
      end
      FaultIdChange: begin
        fault_cycle.push_back(due + IdChangeBeat - 2);
        fault_kind.push_back(FaultId);
        target.stream_cut_cycle = due + IdChangeBeat;
        target.stream_cut_mask = NStreams'(1 << FaultStream);
        landing = sb.count_order(due + IdChangeBeat);
        what = $sformatf("stream %0d with the next id on beat %0d", FaultStream, IdChangeBeat);
      end
      default: begin
        // Every stream stops for one beat, which cuts them, and starts again
        fault_cycle.push_back(due + GapBeat - 2);
        fault_kind.push_back(FaultValid);
        target.cut_cycle = due + GapBeat;
        landing = sb.count_order(due + GapBeat + 1);
        what = $sformatf("no stream valid on beat %0d", GapBeat);
      end
    endcase
    $display("order fault on lane %0d event %08h: %s, ORDER_ERRORS due in cycle %0d", FaultLane,
             target.ev.start_id, what, landing);

    // IRQ_STATUS and ORDER_ERRORS read around the landing, one of them on it
    // or the cycle before
    irq_clear_before(landing);
    case (n % 4)
      0: begin
        irq_read_at(landing - 1);
        counter_read_at(-1, RegOrderErrors, landing + 2, {"ORDER_ERRORS after ", what});
      end
      1: begin
        counter_read_at(-1, RegOrderErrors, landing - 1, {"ORDER_ERRORS before ", what});
        irq_read_at(landing + 2);
      end
      2: begin
        irq_read_at(landing);
        counter_read_at(-1, RegOrderErrors, landing + 3, {"ORDER_ERRORS after ", what});
      end
      default: begin
        counter_read_at(-1, RegOrderErrors, landing, {"ORDER_ERRORS on ", what});
        irq_read_at(landing + 3);
      end
    endcase
    while (cycle < target.grid + Latency + 10) tick();
  endtask

  task automatic run_order_errors();
    int n;
    start_traffic(n_events);
    ticks(400);
    apb_write(RegIrqMask, 32'h0000_0FFF);
    n = 0;
    for (int round = 0; round < FaultRounds; round++)
    for (int k = 0; k < FaultKinds; k++) begin
      order_fault(k, n + round);
      n++;
    end
    lanes.events_left = 0;
    drain();
    check_edge_reads();
    if (sb.chip_counter(RegOrderErrors) != FaultRounds * FaultKinds)
      $fatal(1, "scoreboard ORDER_ERRORS image %0d after %0d faults", sb.chip_counter(RegOrderErrors),
             FaultRounds * FaultKinds);
    check_chip_counter(RegOrderErrors, "ORDER_ERRORS");
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    apb_check(RegTmErrors, skipped_headers, '1, "TM_ERRORS");
    check_instance_counters(0);
    $display("order faults: %0d events substituted, %0d cut short", sb.events_subst, sb.events_cut);
  endtask

  // Mode 14: interrupt edges next to TM_ERRORS landings
  task automatic run_irq_tm();
    int held;
    int plan[$];
    int j;
    int swap;
    held = 4;
    start_traffic(n_events);
    ticks(500);
    apb_write(RegSoftReset, 32'h0);
    apb_write(RegIrqMask, 32'h0000_0FFF);
    for (int round = 0; round < EdgeRounds; round++) begin
      plan.delete();
      for (int k = 0; k < 3 * EdgeKinds; k++) plan.push_back(k);
      for (int k = plan.size() - 1; k > 0; k--) begin
        j = $urandom_range(k, 0);
        swap = plan[k];
        plan[k] = plan[j];
        plan[j] = swap;
      end
      foreach (plan[k]) irq_edge(plan[k] / 3, plan[k] % 3 - 1, held, EdgeOnTmErrors);
    end
    ticks(100);

    lanes.events_left = 0;
    drain();
    check_edge_reads();
    if (sb.chip_counter(RegTmErrors) != skipped_headers + 3 * EdgeKinds * EdgeRounds)
      $fatal(1, "scoreboard TM_ERRORS image %0d after %0d stray headers", sb.chip_counter(RegTmErrors),
             3 * EdgeKinds * EdgeRounds);
    check_chip_counter(RegTmErrors, "TM_ERRORS");
    check_chip_counter(RegDiscarded, "DISCARDED");
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    apb_check(RegOrderErrors, 0, '1, "ORDER_ERRORS");
    check_instance_counters(0);
    edge_source = EdgeOnTmErrors;
    edge_cases_required = 1;
  endtask

  // Mode 15: jet configuration epochs, resets and JET_OVERFLOW under traffic

  // The lane's next event that still leaves whole, with beat 0 due at or after a cycle
  function automatic brm_chip_expect next_event(int lane, longint from);
    foreach (sb.queue[lane][i])
    if (!sb.queue[lane][i].must_subst && sb.queue[lane][i].cut_cycle < 0 && sb.queue[lane][i].due() >= from)
      return sb.queue[lane][i];
    return null;
  endfunction

  // Shadow write with its transfer ending on a given beat of an event of the lane
  task automatic write_in_event(int lane, int beat, bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    brm_chip_expect x;
    x = null;
    while (x == null) begin
      x = next_event(lane, cycle + 4 + write_waits - beat);
      if (x == null) tick();
    end
    if (x.due() + beat < cycle + 2 + write_waits) $fatal(1, "write for beat %0d of lane %0d too late", beat, lane);
    while (cycle < x.due() + beat - 2 - write_waits) tick();
    apb_write(addr, data, strb);
  endtask

  // Jet beat 0 of the next event with the overflow bit, at least lead cycles ahead
  task automatic wait_overflow(int lead, output longint first, output int lane);
    longint t0;
    t0 = cycle;
    first = jets.next_overflow(cycle + lead, lane);
    while (first < 0) begin
      if (cycle - t0 > 40 * EventPeriod) $fatal(1, "no event with the jet overflow bit in %0d cycles", cycle - t0);
      tick();
      first = jets.next_overflow(cycle + lead, lane);
    end
  endtask

  task automatic check_jet_registers(string when);
    apb_check(RegJetSeed, sb.jet_read(RegJetSeed), '1, {"JET_SEED ", when});
    apb_check(RegJetCone, sb.jet_read(RegJetCone), '1, {"JET_CONE ", when});
  endtask

  task automatic run_jet();
    int seeds[$];
    int cones[$];
    int lane;
    int soft_lane;
    int cut_lane;
    int subst_before;
    int lost_before;
    int events_before[NLanes];
    int lengths[$];
    int length;
    int position;
    longint after;
    longint grid;
    longint first;
    longint landing;
    longint access;
    longint low;
    longint rewrite;
    bit [31:0] expected;
    bit [31:0] cut_id;
    brm_chip_expect x;
    brm_jet_expect cut_jets;
    seeds = '{400, 2000, 400, 2000, 1280, 400};
    cones = '{20000, 2000, 2000, 20000, 8403, 2000};
    start_traffic(n_events);
    ticks(400);

    // Defaults and field widths
    apb_check(RegJetSeed, 32'(`BRM_DEF_JET_SEED), '1, "JET_SEED default");
    apb_check(RegJetCone, 32'(`BRM_DEF_JET_CONE), '1, "JET_CONE default");
    apb_write(RegJetSeed, 32'hFFFF_FFFF);
    apb_write(RegJetCone, 32'hFFFF_FFFF);
    check_jet_registers("after writing all ones");

    // Commit rounds. The shadow writes end on a beat of an event of the
    // round's lane, and the copy lands at an event start or inside the jet
    // lane's work on an event.
    foreach (seeds[n]) begin
      lane = n % NLanes;
      write_in_event(lane, $urandom_range(OutBeats - 1, 0), RegJetSeed, seeds[n]);
      if (n % 2 == 1) begin
        write_in_event(lane, $urandom_range(OutBeats - 1, 0), RegJetCone, cones[n] & 32'hFF, 4'h1);
        apb_write(RegJetCone, cones[n] & 32'hFF00, 4'h2);
      end else begin
        apb_write(RegJetCone, cones[n]);
      end
      check_jet_registers($sformatf("in commit round %0d", n));

      after = cycle + 20;
      if (sb.copy_done() + `BRM_COMMIT_DRAIN > after) after = sb.copy_done() + `BRM_COMMIT_DRAIN;
      if (n % 2 == 0) begin
        grid = next_grid(lane, after);
        commit(0, grid + DistStages - 1 - (n / 2) % 2);
      end else begin
        x = null;
        while (x == null) begin
          x = next_event(lane, ((after > cycle + 10) ? after : cycle + 10) - 29);
          if (x == null) tick();
        end
        commit(0, x.due() + 29);
      end

      // A second COMMIT inside the drain, with a JET_CONE write that waits for it
      if (n == 1 || n == 3) begin
        apb_write(RegJetSeed, 32'd600);
        sb.on_commit_req(cycle);
        apb_write(RegCommit, 32'h1);
        apb_check(RegCommit, 32'h1, 32'h1, "COMMIT inside the drain");
        apb_write(RegJetCone, 32'd5000);
        if (apb.waits == 0) $fatal(1, "JET_CONE write during a pending COMMIT got no wait states");
        sb.on_commit_ack();
        commits_done++;
        apb_check(RegCommit, 32'h0, 32'h1, "COMMIT after the held JET_CONE write");
        check_status("after the held JET_CONE write");
        check_jet_registers("after the held write");
      end
      ticks($urandom_range(400, 150));
    end

    // JET_OVERFLOW next to its landings, in the cycle before and on it
    for (int s = 0; s < NLanes; s++) check_chip_counter(jet_overflow_reg(s), $sformatf("JET_OVERFLOW %0d", s));
    for (int n = 0; n < 4; n++) begin
      wait_overflow(10, first, lane);
      landing = first + 1;
      counter_read_at(-1, jet_overflow_reg(lane), landing - 1 + n % 2, $sformatf(
                      "JET_OVERFLOW %0d, count due in cycle %0d", lane, landing));
    end

    // CNT_CLEAR bit 8, then once with its zero cycle on a landing, which
    // clears the count, and once a cycle before it, which keeps it
    apb_write(RegCntClear, CntClearChip);
    for (int s = 0; s < NLanes; s++)
      check_chip_counter(jet_overflow_reg(s), $sformatf("JET_OVERFLOW %0d after CNT_CLEAR", s));
    for (int n = 0; n < 2; n++) begin
      wait_overflow(10 + write_waits, first, lane);
      landing = first + 1;
      access = landing - 2 - n;
      apb_write_at(access + write_waits, RegCntClear, CntClearChip);
      if (apb.setup_cycle + 1 != access)
        $fatal(1, "CNT_CLEAR access phase at %0d, planned %0d", apb.setup_cycle + 1, access);
      counter_read_at(-1, jet_overflow_reg(lane), landing + 2, $sformatf(
                      "JET_OVERFLOW %0d after CNT_CLEAR at %0d from its landing", lane, access + 2 - landing));
      expected = sb.chip_counter(jet_overflow_reg(lane), landing + 2);
      if (expected != 32'(n)) $fatal(1, "model JET_OVERFLOW %0d after CNT_CLEAR case %0d", expected, n);
    end

    // rst_n during the jet beats of an event, released outside every header window
    lost_before = jets.events_lost;
    first = jets.next_jets(cycle + 12, lane);
    while (first < 0) begin
      tick();
      first = jets.next_jets(cycle + 12, lane);
    end
    low = first + $urandom_range(JetBeats - 2, 1);
    for (int n = 2; n <= SlotSpacing + 2; n++) if (clean_release(low + n)) lengths.push_back(n);
    length = lengths[$urandom_range(lengths.size() - 1, 0)];
    $display("jet test: rst_n low from %0d for %0d cycles, jet beat %0d of lane %0d", low, length, low - first,
             lane);
    rst_pulse(low, length);
    if (jets.events_lost == lost_before) $fatal(1, "rst_n met no jet event in flight");
    for (int s = 0; s < NLanes; s++) events_before[s] = jets.lane_events[s];
    for (int s = 0; s < NLanes; s++) while (jets.lane_events[s] < events_before[s] + 3) tick();
    for (int s = 0; s < NLanes; s++)
      check_chip_counter(jet_overflow_reg(s), $sformatf("JET_OVERFLOW %0d after rst_n", s));
    check_jet_registers("after rst_n");

    // Soft reset of one instance: its lane goes on with null events
    soft_lane = 1;
    subst_before = jets.lane_subst[soft_lane];
    soft_reset(soft_lane, 1);
    ticks(200);
    soft_reset(soft_lane, 0);
    sb.require_clean(soft_lane, cycle, 5);

    // A COMMIT pending on a drain that a soft reset ends early. The first
    // COMMIT copies in the start cycle of an event of the lane, so the event
    // keeps the old epoch. The soft reset then cuts it after beat 0, and the
    // second COMMIT rewrites the old epoch's bank in the cycle before that beat.
    cut_lane = 3;
    apb_write(RegJetSeed, 32'd400);
    apb_write(RegJetCone, 32'd20000);
    after = cycle + 20;
    if (sb.copy_done() + `BRM_COMMIT_DRAIN > after) after = sb.copy_done() + `BRM_COMMIT_DRAIN;
    grid = next_grid(cut_lane, after);
    commit(0, grid + DistStages - 1);
    x = null;
    foreach (sb.queue[cut_lane][i]) if (sb.queue[cut_lane][i].grid == grid) x = sb.queue[cut_lane][i];
    if (x == null) $fatal(1, "no event at grid point %0d of lane %0d", grid, cut_lane);
    position = sb.epochs[cut_lane].position(grid + DistStages);
    if (sb.epochs[cut_lane].copy_at(position + 1) != grid + DistStages)
      $fatal(1, "first COMMIT copied at %0d, planned %0d", sb.epochs[cut_lane].copy_at(position + 1), grid + DistStages);
    apb_write(RegJetSeed, 32'd2000);
    apb_write(RegJetCone, 32'd2000);
    sb.on_commit_req(cycle);
    apb_write(RegCommit, 32'h1);
    apb_check(RegCommit, 32'h1, 32'h1, "COMMIT pending on the drain");
    apb_write_at(x.due() - 4 + write_waits, RegSoftReset, 32'(1 << cut_lane));
    sb.soft_begin(cut_lane, access_next());
    if (x.cut_cycle != x.due() + 1)
      $fatal(1, "soft reset cuts event %08h at cycle %0d, its beat 1 is at %0d", x.ev.start_id, x.cut_cycle, x.due() + 1);
    rewrite = sb.epochs[cut_lane].copy_at(position + 2);
    if (sb.epochs[cut_lane].size() != position + 3 || rewrite != x.due() - 1)
      $fatal(1, "second COMMIT copied by instance %0d at %0d, beat 0 of the cut event at %0d", cut_lane, rewrite,
             x.due());
    cut_id = x.ev.start_id;
    jets.watch_event(cut_lane, cut_id);
    $display("jet test: lane %0d event %08h of epoch %0d cut after beat 0 at %0d, its bank rewritten in cycle %0d",
             cut_lane, cut_id, position, x.due(), rewrite);
    wait_commit_clear(1);
    sb.on_commit_ack();
    commits_done++;
    ticks(150);
    soft_reset(cut_lane, 0);
    sb.require_clean(cut_lane, cycle, 5);
    check_jet_registers("after the soft resets");

    while (sb.clean_left[soft_lane] > 0 || sb.clean_seen[soft_lane] < 5 || sb.clean_left[cut_lane] > 0 ||
           sb.clean_seen[cut_lane] < 5)
      tick();
    ticks(EventPeriod * $urandom_range(3, 1) + $urandom_range(EventPeriod - 1, 0));
    apb_write(RegCntClear, CntClearChip);
    lanes.events_left = 0;
    drain();

    check_edge_reads();
    check_instance_counters(1);
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    check_chip_counter(RegOrderErrors, "ORDER_ERRORS");
    check_chip_counter(RegTmErrors, "TM_ERRORS");

    // What the test must have met
    if (!jets.watched[cut_lane].exists(cut_id)) $fatal(1, "jets of the cut event %08h were never checked", cut_id);
    cut_jets = jets.watched[cut_lane][cut_id];
    if (!cut_jets.tuser[TuserError] || !cut_jets.tuser[TuserSubst] || cut_jets.cfg_index != sb.epochs[cut_lane].cfg_index[position + 2])
      $fatal(1, "cut event %08h: jet TUSER %012h, bank configuration %0d", cut_id, cut_jets.tuser, cut_jets.cfg_index);
    if (jets.lane_subst[soft_lane] == subst_before) $fatal(1, "no substituted jet event on lane %0d", soft_lane);
    if (jets.events_sensitive == 0) $fatal(1, "no event whose jets depend on its epoch");
    if (jets.events_overflow == 0) $fatal(1, "no event with the jet overflow bit");
    if (sb.parity_seen[0] == 0 || sb.parity_seen[1] == 0)
      $fatal(1, "events saw only one epoch parity (%0d/%0d)", sb.parity_seen[0], sb.parity_seen[1]);
    foreach (seeds[n])
      if (jets.used_cfg(seeds[n], cones[n]) == 0)
        $fatal(1, "no unflagged event used JET_SEED %0d JET_CONE %0d", seeds[n], cones[n]);
    jets.print_configurations();
  endtask

  // Lane 0 carries slot 2, with link 3 its only link at offset 0, the other
  // object links at offsets 1 to 4 and the vertex word at 6, and slot 0 moves
  // to lane 2. Slot 1 runs 40 cycles ahead of slot 2, so an event of slot 1
  // moved to lane 0 ends 9 cycles before the next grid point of slot 2.
  localparam int TmLane = 0;
  localparam int TmSlot = 2;
  localparam int TmLink = 3;
  localparam int TmOtherSlot = 1;
  localparam int TmLoneLead = 20;
  localparam int TmStrayAt = 30;
  localparam bit [31:0] TmFirstId = 32'd200;
  localparam int TmFollowSlot = 3;
  localparam bit [31:0] TmFollowId = 32'd300;
  localparam int TmCopyLink = 7;

  // A slot that ran this many events on a late grid has sent the oldest of
  // them before the early lock, and the next one falls under 60 cycles after it
  localparam int TmLongRun = 5;

  typedef struct {
    longint grid;
    int offset;
    int advance;
  } tm_start_t;

  // Starts and outcomes of slot 2 planned from its schedule
  tm_start_t          tm_plan      [$];
  longint             tm_whole     [$];
  longint             tm_flagged   [$];
  longint             tm_late      [$];
  longint             tm_dropped   [$];
  longint             tm_subst     [$];
  int                 tm_plan_early;
  int                 tm_plan_unlocks;
  int                 tm_plan_gave_way;

  function automatic bit tm_case(string name);
    for (int i = 0; i < tm_cases.len(); i++) if (tm_cases.substr(i, i) == name) return 1;
    return 0;
  endfunction

  function automatic longint tm_grid(int slot, int index);
    return lanes.grid_base[slot] + EventPeriod * index;
  endfunction

  task automatic tm_setup(string all_cases);
    tm_prepare(all_cases);
    tm_start();
  endtask

  // Schedule of the directed lanes, which a test may change before tm_start
  task automatic tm_prepare(string all_cases);
    if (!$value$plusargs("tm_cases=%s", tm_cases)) tm_cases = all_cases;
    tm_lane_timing(TmLane);
    lanes.slot_lane[TmSlot] = TmLane;
    lanes.slot_lane[0] = TmSlot;
    lanes.slot_phase = '{0, 10, 50, 30, 40, 20};
    lanes.keep_sent = 1;
  endtask

  function automatic void tm_lane_timing(int lane);
    for (int k = 0; k < NObjLinks; k++) lanes.lane_off[lane][k] = (k == TmLink) ? 0 : 1 + k % 4;
    lanes.vertex_at[lane] = 6;
  endfunction

  task automatic tm_start();
    tm = new();
    tm.reset(release_cycle);
    start_traffic(n_events);
    $display("cases %s, lane %0d header offsets %p, vertex word at %0d", tm_cases, TmLane,
             lanes.lane_off[TmLane], lanes.vertex_at[TmLane]);
    $display("slot lanes %p, phases %p", lanes.slot_lane, lanes.slot_phase);
  endtask

  // A word goes into its link's queue once every event before it is queued
  task automatic tm_word(longint at, bit [63:0] data, bit last, int lane = TmLane, int k = TmLink);
    while (cycle < at - 5) tick();
    lanes.add_word(lane, k, at, data, last);
  endtask

  // Word at cycle t of the event sent on a lane at a grid point, on link k
  // after its trailer. The instance gets it with the event, so it joins the
  // event's beats. A packet that reaches cycle t is first packed densely, and
  // the event is queued again whole, because 5 cycles before its grid point
  // the lane holds no other word.
  task automatic tm_event_word(int lane, int k, longint grid, int t, bit [63:0] data, bit last);
    brm_event ev;
    beat_t b;
    bit repack;
    while (cycle < grid - 5) tick();
    if (cycle > grid - 5) $fatal(1, "word for the event at grid point %0d planned at cycle %0d", grid, cycle);
    ev = null;
    foreach (lanes.sent[lane][i]) if (lanes.sent[lane][i].t0 == grid) ev = lanes.sent[lane][i];
    if (ev == null) $fatal(1, "no event sent on lane %0d at grid point %0d", lane, grid);
    repack = ev.beats[k][ev.beats[k].size()-1].t >= t;
    if (repack) lanes.gen[ev.slot].repack_words(ev, k, 0, ev.beats[k][0].t);
    b.t = t;
    b.data = data;
    b.last = last;
    ev.beats[k].push_back(b);
    ev.kind = $sformatf("%s, word %016h on link %0d at T0+%0d", ev.kind, data, k, t);
    if (repack) begin
      lanes.link[lane].flush();
      lanes.link[lane].add(ev);
    end else begin
      lanes.add_word(lane, k, grid + t, data, last);
    end
  endtask

  // Word with TLAST low and no header marker
  task automatic tm_lone_word(longint at);
    tm_word(at, {8'h00, 24'($urandom), 32'($urandom)}, 1'b0);
  endtask

  // Header naming the slot and its trailer, outside every window
  task automatic tm_stray(longint at);
    bit [63:0] header;
    header = header_word(lanes.gen[TmSlot].next_id, 3'(TmSlot));
    tm_word(at, header, 1'b0);
    tm_word(at + 1, trailer_word(crc32_word(`BRM_CRC32_INIT, header)), 1'b1);
  endtask

  // Event of slot 1 on lane 0, 40 cycles before the next event of slot 2,
  // whose event before it is not sent
  function automatic void tm_move(int index, string kind, ref longint clean[$], ref longint flagged[$]);
    lanes.route[TmSlot][index-1] = -1;
    lanes.route[TmOtherSlot][index] = TmLane;
    lanes.inject[TmOtherSlot][index] = kind;
    flagged.push_back(tm_grid(TmOtherSlot, index));
    clean.push_back(tm_grid(TmSlot, index));
  endfunction

  // Events of slot 2 from its grid point j on lose link 3
  function automatic void tm_lose(int first, int count, string kind, ref int discarded);
    for (int j = first; j < first + count; j++) begin
      lanes.inject[TmSlot][j] = kind;
      if (kind == "marker_a4") discarded++;
    end
  endfunction

  // Grid points first to first + 3 of slot 2 carry no event, and stray
  // headers after the first three unlock it
  function automatic void tm_gap(int first);
    for (int j = first; j <= first + 3; j++) lanes.route[TmSlot][j] = -1;
  endfunction

  task automatic tm_gap_strays(int first, ref int strays);
    for (int j = first; j <= first + 2; j++) begin
      tm_stray(tm_grid(TmSlot, j) + TmStrayAt);
      strays++;
    end
  endtask

  function automatic void tm_plan_start(longint grid, int offset, int advance);
    tm_start_t p;
    p.grid = grid;
    p.offset = offset;
    p.advance = advance;
    tm_plan.push_back(p);
  endfunction

  // Events of a late grid at an early lock. The collector moves those still
  // queued, up to four, back to their grid points and substitutes them,
  // because their instance keeps the late T0. After a longer run, those sent
  // already keep the late grid, and the oldest one that moves leaves no beat.
  function automatic void tm_plan_run(longint run[$]);
    int n;
    n = run.size();
    foreach (run[i]) begin
      if (n < TmLongRun || i > n - TmLongRun + 1) tm_subst.push_back(run[i]);
      else if (i == n - TmLongRun + 1) tm_dropped.push_back(run[i]);
      else tm_late.push_back(run[i]);
    end
  endfunction

  // Starts and outcomes of slot 2 by the distributor rules, for lanes with
  // lane 0's timing, where an event without link 3 shows its first headers
  // one cycle late. Every lock here sees several links, because the other
  // links send their headers too, so no late claim relocks the slot. A gap in
  // the schedule unlocks the slot when gaps_unlock is set.
  function automatic void tm_plan_slot(bit gaps_unlock);
    bit unlocked;
    bit late;
    bit lost;
    longint g;
    longint run[$];
    unlocked = 1;
    late = 0;
    for (int j = 0; tm_grid(TmSlot, j) < lanes.next_grid[TmSlot]; j++) begin
      g = tm_grid(TmSlot, j);
      if (lanes.route[TmSlot].exists(j) && lanes.route[TmSlot][j] < 0) begin
        if (gaps_unlock && !unlocked) begin
          tm_plan_unlocks++;
          unlocked = 1;
          late = 0;
          foreach (run[i]) tm_late.push_back(run[i]);
          run.delete();
        end
        continue;
      end
      lost = lanes.inject[TmSlot].exists(j);

      // Locks: after rst_n or an unlock, and early when link 3 returns to a
      // late grid, on which it has been missing since the lock
      if (unlocked || (!lost && late)) begin
        if (!lost && late) begin
          tm_plan_start(g, 0, 1);
          tm_plan_early++;
          if (run.size() != 0) tm_plan_gave_way++;
          tm_plan_run(run);
          run.delete();
        end else begin
          tm_plan_start(lost ? g + 1 : g, 0, 0);
        end
        unlocked = 0;
        late = lost;

      // Claims: on the late grid at offset 0, or one cycle late on the grid
      end else begin
        if (lost && late) tm_plan_start(g + 1, 0, 0);
        else tm_plan_start(g, lost ? 1 : 0, 0);
      end

      if (lost && late) run.push_back(g);
      else if (lost) tm_flagged.push_back(g);
      else tm_whole.push_back(g);
    end
    foreach (run[i]) tm_late.push_back(run[i]);
  endfunction

  function automatic brm_chip_expect tm_event(longint grid);
    foreach (tm_events[i]) if (tm_events[i].input_grid == grid) return tm_events[i];
    return null;
  endfunction

  // How the events of given grid points at the inputs left, and that beat 47
  // of each left late cycles after its grid point + 300
  function automatic void tm_check_events(longint grids[$], string outcome, int late = 0);
    brm_chip_expect x;
    bit ok;
    foreach (grids[i]) begin
      x = tm_event(grids[i]);
      if (x == null) begin
        finding($sformatf("no event start for grid point %0d, expected a %s event", grids[i], outcome));
        continue;
      end
      case (outcome)
        "whole": ok = x.delivered && !x.flags_seen[`BRM_FLAG_ERROR];
        "flagged": ok = x.delivered && x.flags_seen[`BRM_FLAG_ERROR] && x.flags_seen[`BRM_FLAG_FRAMING];
        "dropped": ok = x.dropped && !x.delivered;
        default: ok = !x.delivered && x.flags_seen[`BRM_FLAG_SUBST];
      endcase
      if (!ok)
        finding($sformatf("event of slot %0d at grid point %0d left %s with flags %04h, expected %s",
                          x.lane, grids[i], x.dropped ? "no beat" : x.delivered ? "from the instance" : "substituted",
                          x.flags_seen, outcome));
      if (outcome == "dropped") begin
        $display("slot %0d grid point %0d: no beat, due at %0d", x.lane, grids[i], x.due());
        continue;
      end
      if (x.grid != grids[i] + late)
        finding($sformatf("event of slot %0d at grid point %0d left at grid point + %0d, expected + %0d",
                          x.lane, grids[i], x.grid - grids[i] + Latency, late + Latency));
      $display("slot %0d grid point %0d: %s, TUSER %04h_%08h, beat 0 in cycle %0d, beat 47 in cycle %0d", x.lane,
               grids[i], outcome, x.flags_seen, x.ev.start_id, x.due(), x.grid + Latency);
    end
  endfunction

  // Starts of slot 2 issued by the distributor model against the plan
  function automatic void tm_check_starts();
    tm_start_t p;
    int n;
    n = 0;
    foreach (tm.history[i]) begin
      if (tm.history[i].slot != TmSlot) continue;
      if (n < tm_plan.size()) p = tm_plan[n];
      if (n >= tm_plan.size() || tm.history[i].grid != p.grid || tm.history[i].offset != p.offset ||
          tm.history[i].advance != p.advance)
        finding($sformatf("start %0d of slot %0d: grid point %0d offset %0d advance %0d, expected %0d %0d %0d",
                          n, TmSlot, tm.history[i].grid, tm.history[i].offset, tm.history[i].advance,
                          (n < tm_plan.size()) ? p.grid : -1, (n < tm_plan.size()) ? p.offset : -1,
                          (n < tm_plan.size()) ? p.advance : -1));
      n++;
    end
    if (n != tm_plan.size()) finding($sformatf("%0d starts of slot %0d, expected %0d", n, TmSlot, tm_plan.size()));
  endfunction

  // Locks of the distributor model against the plan, then every outcome. No
  // lock of the plan leaves the slot fresh, so none is late.
  function automatic void tm_check_plan();
    tm_check_starts();
    if (tm.early_locks != tm_plan_early || tm.late_locks != 0 || tm.unlocks != tm_plan_unlocks)
      finding($sformatf("distributor model: %0d early locks, %0d late locks, %0d unlocks, planned %0d, 0 and %0d",
                        tm.early_locks, tm.late_locks, tm.unlocks, tm_plan_early, tm_plan_unlocks));
    tm_check_events(tm_flagged, "flagged");
    tm_check_events(tm_late, "flagged", 1);
    tm_check_events(tm_subst, "substituted");
    tm_check_events(tm_dropped, "dropped");
    tm_check_events(tm_whole, "whole");
    $display("slot %0d: %0d starts, %0d early locks, %0d late locks, %0d unlocks, %0d events moved", TmSlot,
             tm_plan.size(), tm_plan_early, tm.late_locks, tm_plan_unlocks, sb.events_moved);
  endfunction

  // Counts of the models against the plan, then the registers against the
  // models. Every substituted event of slot 2 is one that the collector moved
  // or left without a beat, and none of them is an order error. With
  // plan_flagged set, every event of slot 2 that lost link 3 counts in
  // FLAGGED of its instance, except the ones that gave way.
  task automatic tm_check_counters(int tm_errors, int discarded, bit plan_flagged = 0);
    int substituted;
    int flagged;
    substituted = tm_subst.size() + tm_dropped.size();
    flagged = tm_flagged.size() + tm_late.size() + tm_subst.size() + tm_dropped.size() - tm_plan_gave_way;
    if (tm.tm_errors != tm_errors || tm.discarded != discarded || sb.events_subst + sb.events_dropped != substituted ||
        sb.chip_counter(RegOrderErrors) != 0)
      finding($sformatf("models: %0d time-multiplex errors, %0d discarded words, %0d substituted events, %0d order errors, planned %0d, %0d, %0d and 0",
                        tm.tm_errors, tm.discarded, sb.events_subst + sb.events_dropped,
                        sb.chip_counter(RegOrderErrors), tm_errors, discarded, substituted));
    if (plan_flagged && (sb.counter_value(TmSlot, InstEvents) != tm_plan.size() ||
                         sb.counter_value(TmSlot, InstFlagged) != flagged))
      finding($sformatf("model of instance %0d: EVENTS %0d, FLAGGED %0d, planned %0d and %0d (%0d gave way)", TmSlot,
                        sb.counter_value(TmSlot, InstEvents), sb.counter_value(TmSlot, InstFlagged),
                        tm_plan.size(), flagged, tm_plan_gave_way));
    check_chip_counter(RegTmErrors, "TM_ERRORS");
    check_chip_counter(RegDiscarded, "DISCARDED");
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    check_chip_counter(RegOrderErrors, "ORDER_ERRORS");
    check_instance_counters(1);
    $display("DISCARDED reads %0d, TM_ERRORS %0d, SUBSTITUTED %0d, ORDER_ERRORS %0d", sb.chip_counter(RegDiscarded),
             sb.chip_counter(RegTmErrors), sb.chip_counter(RegSubstituted), sb.chip_counter(RegOrderErrors));
    $display("instance %0d reads EVENTS %0d, FLAGGED %0d, with %0d events that gave way", TmSlot,
             sb.counter_value(TmSlot, InstEvents), sb.counter_value(TmSlot, InstFlagged), tm_plan_gave_way);
  endtask

  // Mode 17: packets of lane 0's earliest link left open before an event of slot 2.
  // Cases: u lone word before the first lock, c lone word, a no trailer,
  // b a beat after the trailer.
  task automatic run_tm_packet();
    longint clean[$];
    longint flagged[$];
    int lone;
    tm_setup("ucab");
    if (tm_case("a")) tm_move(6, "no_trailer", clean, flagged);
    if (tm_case("b")) tm_move(9, "after_trailer", clean, flagged);
    lone = 0;
    if (tm_case("u")) begin
      tm_lone_word(tm_grid(TmSlot, 0) - TmLoneLead);
      clean.push_back(tm_grid(TmSlot, 0));
      lone++;
    end
    if (tm_case("c")) begin
      tm_lone_word(tm_grid(TmSlot, 3) - TmLoneLead);
      clean.push_back(tm_grid(TmSlot, 3));
      lone++;
    end
    drain();

    tm_plan_slot(0);
    tm_check_plan();
    tm_check_events(clean, "whole");
    tm_check_events(flagged, "flagged");
    tm_check_counters(0, lone);
  endtask

  // Mode 18: slot 2 locks on a late header, and the next event that has link
  // 3 locks early. The collector moves the late events back to their grid
  // points and substitutes them. Cases: i event 0 loses link 3 after rst_n,
  // c events 0 and 1 lose it, u event 10 after an unlock by stray headers, v
  // events 20 and 21 after a second unlock, r event 12 right after the early
  // lock of event 11, l events 0 to 4. The first loss is the one of event 0.
  // The early lock of event 11 sees every link, so event 12 is claimed one
  // cycle late on the grid and leaves flagged.
  task automatic run_tm_late_lock(bit marker_first, bit ids_200, string all_cases);
    string first_loss;
    string second_loss;
    int discarded;
    int strays;
    if (ids_200) lanes.gen[TmSlot].next_id = TmFirstId;
    tm_setup(all_cases);
    first_loss  = marker_first ? "marker_a4" : "no_packet";
    second_loss = marker_first ? "no_packet" : "marker_a4";
    discarded   = 0;
    strays      = 0;
    if (tm_case("l")) tm_lose(0, TmLongRun, first_loss, discarded);
    else if (tm_case("c")) tm_lose(0, 2, first_loss, discarded);
    else if (tm_case("i")) tm_lose(0, 1, first_loss, discarded);
    if (tm_case("u")) begin
      tm_gap(6);
      tm_lose(10, 1, second_loss, discarded);
    end
    if (tm_case("r")) tm_lose(12, 1, first_loss, discarded);
    if (tm_case("v")) begin
      tm_gap(16);
      tm_lose(20, 2, second_loss, discarded);
    end
    if (tm_case("u")) tm_gap_strays(6, strays);
    if (tm_case("v")) tm_gap_strays(16, strays);
    discarded += 2 * strays;
    drain();

    tm_plan_slot(1);
    tm_check_plan();
    tm_check_counters(strays, discarded, 1);
  endtask

  // Mode 19: slot 2 runs on its grid, and events without link 3 are claimed
  // one cycle late, keep their grid points and move nothing. Event 4 has id
  // 200. Cases: a events 212 and 218, b three in a row from 236.
  task automatic run_tm_two_missing();
    int discarded;
    lanes.gen[TmSlot].next_id = TmFirstId - `BRM_N_SLOTS * 4;
    tm_setup("ab");
    discarded = 0;
    if (tm_case("a")) tm_lose(6, 2, "no_packet", discarded);
    if (tm_case("b")) tm_lose(10, 3, "no_packet", discarded);
    drain();

    tm_plan_slot(0);
    tm_check_plan();
    tm_check_counters(0, discarded, 1);
  endtask

  // Mode 20: a header word naming slot 2 with an old id and TLAST low on link
  // 3 of lane 0, between two of its events. It opens no packet, so the link
  // 3 header of the next event is found. Cases: a at grid point 0 + 40,
  // b at grid point 2 + 55, c at grid point 4 + 59.
  task automatic run_tm_stray_header();
    bit [63:0] stray;
    int strays;
    lanes.gen[TmSlot].next_id = TmFirstId;
    tm_setup("abc");
    stray = header_word(TmFirstId, 3'(TmSlot));
    if (stray != 64'hA502_0000_0000_00C8) $fatal(1, "stray header word %016h", stray);
    strays = 0;
    if (tm_case("a")) begin
      tm_word(tm_grid(TmSlot, 0) + 40, stray, 1'b0);
      strays++;
    end
    if (tm_case("b")) begin
      tm_word(tm_grid(TmSlot, 2) + 55, stray, 1'b0);
      strays++;
    end
    if (tm_case("c")) begin
      tm_word(tm_grid(TmSlot, 4) + 59, stray, 1'b0);
      strays++;
    end
    drain();

    tm_plan_slot(0);
    tm_check_plan();
    tm_check_counters(strays, strays, 1);
  endtask

  // Events of the other slots, whole at their grid points + 300 unless
  // listed as flagged, and one start for every event sent
  function automatic void tm_check_others(longint flagged[$]);
    longint whole[$];
    longint errored[$];
    int starts[NLanes];
    bit listed;
    foreach (starts[s]) starts[s] = 0;
    foreach (tm.history[i]) starts[tm.history[i].slot]++;
    for (int s = 0; s < NLanes; s++)
    if (starts[s] != lanes.generated[s])
      finding($sformatf("slot %0d: %0d starts for %0d events sent", s, starts[s], lanes.generated[s]));
    foreach (tm_events[i]) begin
      if (tm_events[i].lane == TmSlot) continue;
      listed = 0;
      foreach (flagged[j]) if (flagged[j] == tm_events[i].input_grid) listed = 1;
      if (listed) errored.push_back(tm_events[i].input_grid);
      else whole.push_back(tm_events[i].input_grid);
    end
    if (errored.size() != flagged.size())
      finding($sformatf("%0d of %0d flagged events of the other slots were started", errored.size(), flagged.size()));
    tm_check_events(whole, "whole");
    tm_check_events(errored, "flagged");
    $display("other slots: %0d events whole, %0d flagged", whole.size(), errored.size());
  endfunction

  // Id that an event of a slot left with
  function automatic void tm_check_id(int slot, int index, bit [31:0] id);
    brm_chip_expect x;
    x = tm_event(tm_grid(slot, index));
    if (x == null) finding($sformatf("event %0d of slot %0d at grid point %0d: no start", index, slot,
                                     tm_grid(slot, index)));
    else if (x.lane != slot || x.ev.start_id != id)
      finding($sformatf("event %0d of slot %0d at grid point %0d: slot %0d id %0d, expected id %0d", index, slot,
                        tm_grid(slot, index), x.lane, x.ev.start_id, id));
  endfunction

  // Mode 21: late claims after a lock on a whole event keep the grid, so the
  // lane is free again at grid point + 32. Lanes 0 to 2 have lane 0's timing.
  // Slot 3 runs on lane 1, 28 cycles ahead of slot 2 and with ids from 300,
  // slot 0 runs on lane 3 and slot 1 sends nothing. Slot 2 locks on event 200
  // (C). Cases: a event 206 without link 3, slot 3's event 312 on lane 0 at
  // C + 92 and slot 2 on lane 2 from event 212, b events 206 to 230 without
  // link 3.
  task automatic run_tm_late_claim(string all_cases);
    int discarded;
    longint flagged[$];
    lanes.gen[TmSlot].next_id = TmFirstId;
    lanes.gen[TmFollowSlot].next_id = TmFollowId;
    tm_prepare(all_cases);
    tm_lane_timing(1);
    tm_lane_timing(2);
    lanes.slot_lane = '{3, -1, TmLane, 1, 4, 5};
    lanes.slot_phase = '{0, 10, 50, 22, 40, 30};
    tm_start();
    if (tm_grid(TmFollowSlot, 2) != tm_grid(TmSlot, 0) + 92) $fatal(1, "slot 3 off its planned grid");
    discarded = 0;
    if (tm_case("a")) begin
      tm_lose(1, 1, "no_packet", discarded);
      for (int j = 2; j <= n_events; j++) lanes.route[TmSlot][j] = 2;
      lanes.route[TmFollowSlot][2] = TmLane;
    end
    if (tm_case("b")) tm_lose(1, 5, "no_packet", discarded);
    drain();

    tm_plan_slot(0);
    tm_check_plan();
    tm_check_others(flagged);
    for (int j = 0; j <= 6; j++) tm_check_id(TmSlot, j, TmFirstId + 32'(`BRM_N_SLOTS * j));
    tm_check_id(TmFollowSlot, 2, TmFollowId + 32'(`BRM_N_SLOTS * 2));
    tm_check_counters(0, discarded, 1);
  endtask

  // Mode 22: slot 2 runs whole on lane 0, and lane 1, idle since rst_n, shows
  // a copy of event 230's link 3 header with TLAST high 5 cycles before its
  // grid point. Link 3 is in the slot's record, so the copy is refused.
  task automatic run_tm_stray_copy();
    bit [63:0] copy;
    longint flagged[$];
    lanes.gen[TmSlot].next_id = TmFirstId;
    tm_prepare("");
    tm_lane_timing(1);
    tm_lane_timing(2);
    lanes.slot_lane[TmOtherSlot] = -1;
    tm_start();
    copy = header_word(TmFirstId + 32'(`BRM_N_SLOTS * 5), 3'(TmSlot));
    if (copy != 64'hA502_0000_0000_00E6) $fatal(1, "header copy %016h", copy);
    tm_word(tm_grid(TmSlot, 0) + 295, copy, 1'b1, 1, TmLink);
    drain();

    tm_plan_slot(0);
    tm_check_plan();
    tm_check_others(flagged);
    for (int j = 0; j <= 6; j++) tm_check_id(TmSlot, j, TmFirstId + 32'(`BRM_N_SLOTS * j));
    tm_check_counters(1, 1, 1);
  endtask

  // Mode 23: slot 1 runs on lane 1, 24 cycles behind slot 2 on lane 0. Link 7
  // of lane 1 sends a copy of event 224's header with TLAST high in the last
  // cycle of slot 1's event window, which its instance gets and flags, and
  // again in the next cycle, when lane 1 carries no event. Link 7 is in slot
  // 2's record, so the second copy is refused.
  task automatic run_tm_copy_after();
    bit [63:0] copy;
    longint flagged[$];
    longint window;
    lanes.gen[TmSlot].next_id = TmFirstId;
    tm_prepare("");
    tm_lane_timing(1);
    tm_lane_timing(2);
    lanes.slot_lane[TmOtherSlot] = 1;
    lanes.slot_phase = '{0, 44, 20, 30, 40, 50};
    tm_start();
    window = tm_grid(TmOtherSlot, 3);
    if (window + EvtLast != tm_grid(TmSlot, 0) + 235) $fatal(1, "slot 1 off its planned grid");
    copy = header_word(TmFirstId + 32'(`BRM_N_SLOTS * 4), 3'(TmSlot));
    if (copy != 64'hA502_0000_0000_00E0) $fatal(1, "header copy %016h", copy);
    tm_event_word(1, TmCopyLink, window, EvtLast, copy, 1'b1);
    tm_word(window + EvtLast + 1, copy, 1'b1, 1, TmCopyLink);
    flagged.push_back(window);
    drain();

    tm_plan_slot(0);
    tm_check_plan();
    tm_check_others(flagged);
    for (int j = 0; j <= 6; j++) tm_check_id(TmSlot, j, TmFirstId + 32'(`BRM_N_SLOTS * j));
    tm_check_counters(1, 1, 1);
  endtask

  // JET_OVERFLOW of every lane once the last jets have left
  task automatic check_jet_overflow();
    while (!jets.idle()) tick();
    for (int s = 0; s < NLanes; s++)
      check_chip_counter(jet_overflow_reg(s), $sformatf("JET_OVERFLOW %0d at the end", s));
    $display("jet overflow events per lane: %0d %0d %0d %0d %0d %0d", jets.lane_overflow[0], jets.lane_overflow[1],
             jets.lane_overflow[2], jets.lane_overflow[3], jets.lane_overflow[4], jets.lane_overflow[5]);
  endtask

  // Mode 16: tau configuration epochs, resets and TAU_OVERFLOW under traffic

  // Tau beat 0 of the next event with the overflow bit, at least lead cycles ahead
  task automatic wait_tau_overflow(int lead, output longint first, output int lane);
    longint t0;
    t0 = cycle;
    first = taus.next_taus(cycle + lead, 1, lane);
    while (first < 0) begin
      if (cycle - t0 > 40 * EventPeriod) $fatal(1, "no event with the tau overflow bit in %0d cycles", cycle - t0);
      tick();
      first = taus.next_taus(cycle + lead, 1, lane);
    end
  endtask

  task automatic check_tau_registers(string when);
    apb_check(RegTauSeed, sb.tau_read(RegTauSeed), '1, {"TAU_SEED ", when});
    apb_check(RegTauCone, sb.tau_read(RegTauCone), '1, {"TAU_CONE ", when});
    apb_check(RegTauStrip, sb.tau_read(RegTauStrip), '1, {"TAU_STRIP ", when});
    apb_check(RegTauIsoRel, sb.tau_read(RegTauIsoRel), '1, {"TAU_ISO_REL ", when});
  endtask

  // The four tau registers. TAU_SEED ends on a beat of an event of the lane,
  // and TAU_CONE goes in byte writes when split is set.
  task automatic write_tau(int lane, tau_cfg_t c, bit split);
    write_in_event(lane, $urandom_range(OutBeats - 1, 0), RegTauSeed, 32'(c.seed));
    if (split) begin
      apb_write(RegTauCone, {c.iso, c.signal} & 32'h0000_00FF, 4'h1);
      write_in_event(lane, $urandom_range(OutBeats - 1, 0), RegTauCone, {c.iso, c.signal} & 32'hFFFF_FF00,
                     4'hE);
    end else begin
      apb_write(RegTauCone, {c.iso, c.signal});
    end
    apb_write(RegTauStrip, {16'h0, c.strip_phi, c.strip_eta});
    apb_write(RegTauIsoRel, 32'(c.iso_rel));
  endtask

  function automatic tau_cfg_t tau_setting(int seed, int signal, int iso, int strip_eta, int strip_phi,
                                           int iso_rel);
    tau_cfg_t c;
    c.seed = 20'(seed);
    c.signal = 16'(signal);
    c.iso = 16'(iso);
    c.strip_eta = 8'(strip_eta);
    c.strip_phi = 8'(strip_phi);
    c.iso_rel = 8'(iso_rel);
    return c;
  endfunction

  task automatic run_tau();
    tau_cfg_t settings[$];
    tau_cfg_t held;
    int copy_offsets[3];
    int lane;
    int soft_lane;
    int cut_lane;
    int subst_before;
    int lost_before;
    int events_before[NLanes];
    int lengths[$];
    int length;
    int position;
    longint after;
    longint grid;
    longint first;
    longint landing;
    longint access;
    longint low;
    longint rewrite;
    bit [31:0] expected;
    bit [31:0] cut_id;
    brm_chip_expect x;
    brm_tau_expect cut_taus;

    // Every field changes from one round to the next. The last round keeps a
    // low seed, so that TAU_OVERFLOW has counts to read.
    settings.push_back(tau_setting(400, 2000, 20000, 10, 40, 255));
    settings.push_back(tau_setting(2560, 200, 2000, 0, 0, 0));
    settings.push_back(tau_setting(1280, 65535, 65535, 255, 255, 128));
    settings.push_back(tau_setting(768, 1200, 4728, 8, 30, 96));
    settings.push_back(tau_defaults());
    settings.push_back(tau_setting(300, 120, 1500, 3, 12, 32));

    // Copy cycles from candidate beat 0 of an event of the lane: in the
    // capture, in the tau steps and on the tau beats
    copy_offsets = '{30, 76, 113};
    start_traffic(n_events);
    ticks(400);

    // Defaults and field widths
    apb_check(RegTauSeed, 32'(`BRM_TAU_SEED_DEFAULT), '1, "TAU_SEED default");
    apb_check(RegTauCone, {16'(`BRM_TAU_ISO_DEFAULT), 16'(`BRM_TAU_SIGNAL_DEFAULT)}, '1, "TAU_CONE default");
    apb_check(RegTauStrip, {16'h0, 8'(`BRM_TAU_STRIP_PHI_DEFAULT), 8'(`BRM_TAU_STRIP_ETA_DEFAULT)}, '1,
              "TAU_STRIP default");
    apb_check(RegTauIsoRel, 32'(`BRM_TAU_ISO_REL_DEFAULT), '1, "TAU_ISO_REL default");
    apb_write(RegTauSeed, 32'hFFFF_FFFF);
    apb_write(RegTauCone, 32'hFFFF_FFFF);
    apb_write(RegTauStrip, 32'hFFFF_FFFF);
    apb_write(RegTauIsoRel, 32'hFFFF_FFFF);
    check_tau_registers("after writing all ones");

    // Commit rounds, with the copy at an event start or inside the object
    // lane's work on an event
    foreach (settings[n]) begin
      lane = n % NLanes;
      write_tau(lane, settings[n], n % 2 == 1);
      check_tau_registers($sformatf("in commit round %0d", n));

      after = cycle + 20;
      if (sb.copy_done() + `BRM_COMMIT_DRAIN > after) after = sb.copy_done() + `BRM_COMMIT_DRAIN;
      if (n % 2 == 0) begin
        grid = next_grid(lane, after);
        commit(0, grid + DistStages - 1 - (n / 2) % 2);
      end else begin
        x = null;
        while (x == null) begin
          x = next_event(lane, ((after > cycle + 10) ? after : cycle + 10) - copy_offsets[n / 2 % 3] + 1);
          if (x == null) tick();
        end
        commit(0, x.due() + copy_offsets[n / 2 % 3] - 1);
      end

      // A second COMMIT inside the drain, with a TAU_ISO_REL write that waits for it
      if (n == 1 || n == 3) begin
        held = settings[n];
        held.signal = 16'(held.signal + 300);
        apb_write(RegTauCone, {held.iso, held.signal});
        sb.on_commit_req(cycle);
        apb_write(RegCommit, 32'h1);
        apb_check(RegCommit, 32'h1, 32'h1, "COMMIT inside the drain");
        apb_write(RegTauIsoRel, 32'(settings[n].iso_rel));
        if (apb.waits == 0) $fatal(1, "TAU_ISO_REL write during a pending COMMIT got no wait states");
        sb.on_commit_ack();
        commits_done++;
        apb_check(RegCommit, 32'h0, 32'h1, "COMMIT after the held TAU_ISO_REL write");
        check_status("after the held TAU_ISO_REL write");
        check_tau_registers("after the held write");
      end
      ticks($urandom_range(400, 150));
    end

    // TAU_OVERFLOW next to its landings, in the cycle before and on it
    for (int s = 0; s < NLanes; s++) check_chip_counter(tau_overflow_reg(s), $sformatf("TAU_OVERFLOW %0d", s));
    for (int n = 0; n < 4; n++) begin
      wait_tau_overflow(10, first, lane);
      landing = first + 1;
      counter_read_at(-1, tau_overflow_reg(lane), landing - 1 + n % 2, $sformatf(
                      "TAU_OVERFLOW %0d, count due in cycle %0d", lane, landing));
    end

    // CNT_CLEAR bit 8, then once with its zero cycle on a landing, which
    // clears the count, and once a cycle before it, which keeps it
    apb_write(RegCntClear, CntClearChip);
    for (int s = 0; s < NLanes; s++)
      check_chip_counter(tau_overflow_reg(s), $sformatf("TAU_OVERFLOW %0d after CNT_CLEAR", s));
    for (int n = 0; n < 2; n++) begin
      wait_tau_overflow(10 + write_waits, first, lane);
      landing = first + 1;
      access = landing - 2 - n;
      apb_write_at(access + write_waits, RegCntClear, CntClearChip);
      if (apb.setup_cycle + 1 != access)
        $fatal(1, "CNT_CLEAR access phase at %0d, planned %0d", apb.setup_cycle + 1, access);
      counter_read_at(-1, tau_overflow_reg(lane), landing + 2, $sformatf(
                      "TAU_OVERFLOW %0d after CNT_CLEAR at %0d from its landing", lane, access + 2 - landing));
      expected = sb.chip_counter(tau_overflow_reg(lane), landing + 2);
      if (expected != 32'(n)) $fatal(1, "model TAU_OVERFLOW %0d after CNT_CLEAR case %0d", expected, n);
    end

    // rst_n during the tau beats of an event, released outside every header window
    lost_before = taus.events_lost;
    first = taus.next_taus(cycle + 12, 0, lane);
    while (first < 0) begin
      tick();
      first = taus.next_taus(cycle + 12, 0, lane);
    end
    low = first + $urandom_range(TauBeats - 2, 1);
    for (int n = 2; n <= SlotSpacing + 2; n++) if (clean_release(low + n)) lengths.push_back(n);
    length = lengths[$urandom_range(lengths.size() - 1, 0)];
    $display("tau test: rst_n low from %0d for %0d cycles, tau beat %0d of lane %0d", low, length, low - first,
             lane);
    rst_pulse(low, length);
    if (taus.events_lost == lost_before) $fatal(1, "rst_n met no tau event in flight");
    for (int s = 0; s < NLanes; s++) events_before[s] = taus.lane_events[s];
    for (int s = 0; s < NLanes; s++) while (taus.lane_events[s] < events_before[s] + 3) tick();
    for (int s = 0; s < NLanes; s++)
      check_chip_counter(tau_overflow_reg(s), $sformatf("TAU_OVERFLOW %0d after rst_n", s));
    check_tau_registers("after rst_n");

    // Soft reset of one instance: its lane goes on with null events
    soft_lane = 4;
    subst_before = taus.lane_subst[soft_lane];
    soft_reset(soft_lane, 1);
    ticks(200);
    soft_reset(soft_lane, 0);
    sb.require_clean(soft_lane, cycle, 5);

    // A COMMIT pending on a drain that a soft reset ends early. The first
    // COMMIT copies in the start cycle of an event of the lane, so the event
    // keeps the old epoch. The soft reset then cuts it after beat 0, and the
    // second COMMIT rewrites the old epoch's bank in the cycle before that
    // beat, so only the flags keep its taus null.
    cut_lane = 2;
    write_tau(cut_lane, settings[0], 0);
    after = cycle + 20;
    if (sb.copy_done() + `BRM_COMMIT_DRAIN > after) after = sb.copy_done() + `BRM_COMMIT_DRAIN;
    grid = next_grid(cut_lane, after);
    commit(0, grid + DistStages - 1);
    x = null;
    foreach (sb.queue[cut_lane][i]) if (sb.queue[cut_lane][i].grid == grid) x = sb.queue[cut_lane][i];
    if (x == null) $fatal(1, "no event at grid point %0d of lane %0d", grid, cut_lane);
    position = sb.epochs[cut_lane].position(grid + DistStages);
    if (sb.epochs[cut_lane].copy_at(position + 1) != grid + DistStages)
      $fatal(1, "first COMMIT copied at %0d, planned %0d", sb.epochs[cut_lane].copy_at(position + 1), grid + DistStages);
    apb_write(RegTauSeed, 32'd2560);
    apb_write(RegTauCone, {16'd2000, 16'd200});
    sb.on_commit_req(cycle);
    apb_write(RegCommit, 32'h1);
    apb_check(RegCommit, 32'h1, 32'h1, "COMMIT pending on the drain");
    apb_write_at(x.due() - 4 + write_waits, RegSoftReset, 32'(1 << cut_lane));
    sb.soft_begin(cut_lane, access_next());
    if (x.cut_cycle != x.due() + 1)
      $fatal(1, "soft reset cuts event %08h at cycle %0d, its beat 1 is at %0d", x.ev.start_id, x.cut_cycle, x.due() + 1);
    rewrite = sb.epochs[cut_lane].copy_at(position + 2);
    if (sb.epochs[cut_lane].size() != position + 3 || rewrite != x.due() - 1)
      $fatal(1, "second COMMIT copied by instance %0d at %0d, beat 0 of the cut event at %0d", cut_lane, rewrite,
             x.due());
    cut_id = x.ev.start_id;
    taus.watch_event(cut_lane, cut_id);
    $display("tau test: lane %0d event %08h of epoch %0d cut after beat 0 at %0d, its bank rewritten in cycle %0d",
             cut_lane, cut_id, position, x.due(), rewrite);
    wait_commit_clear(1);
    sb.on_commit_ack();
    commits_done++;
    ticks(150);
    soft_reset(cut_lane, 0);
    sb.require_clean(cut_lane, cycle, 5);
    check_tau_registers("after the soft resets");

    while (sb.clean_left[soft_lane] > 0 || sb.clean_seen[soft_lane] < 5 || sb.clean_left[cut_lane] > 0 ||
           sb.clean_seen[cut_lane] < 5)
      tick();
    ticks(EventPeriod * $urandom_range(3, 1) + $urandom_range(EventPeriod - 1, 0));
    apb_write(RegCntClear, CntClearChip);
    lanes.events_left = 0;
    drain();

    check_edge_reads();
    check_instance_counters(1);
    check_chip_counter(RegSubstituted, "SUBSTITUTED");
    check_chip_counter(RegOrderErrors, "ORDER_ERRORS");
    check_chip_counter(RegTmErrors, "TM_ERRORS");

    // What the test must have met
    if (!taus.watched[cut_lane].exists(cut_id)) $fatal(1, "taus of the cut event %08h were never checked", cut_id);
    cut_taus = taus.watched[cut_lane][cut_id];
    if (!cut_taus.tuser[TuserError] || !cut_taus.tuser[TuserSubst] ||
        cut_taus.cfg_index != sb.epochs[cut_lane].cfg_index[position + 2])
      $fatal(1, "cut event %08h: tau TUSER %012h, bank configuration %0d", cut_id, cut_taus.tuser, cut_taus.cfg_index);
    if (taus.lane_subst[soft_lane] == subst_before) $fatal(1, "no substituted tau event on lane %0d", soft_lane);
    if (taus.events_sensitive == 0) $fatal(1, "no event whose taus depend on its epoch");
    if (taus.events_overflow == 0) $fatal(1, "no event with the tau overflow bit");
    if (taus.events_full == 0) $fatal(1, "no event with 8 taus");
    if (sb.parity_seen[0] == 0 || sb.parity_seen[1] == 0)
      $fatal(1, "events saw only one epoch parity (%0d/%0d)", sb.parity_seen[0], sb.parity_seen[1]);
    foreach (settings[n])
      if (taus.used_cfg(settings[n]) == 0) $fatal(1, "no unflagged event used %s", tau_cfg_text(settings[n]));
  endtask

  // TAU_OVERFLOW of every lane once the last taus have left
  task automatic check_tau_overflow();
    while (!taus.idle()) tick();
    for (int s = 0; s < NLanes; s++)
      check_chip_counter(tau_overflow_reg(s), $sformatf("TAU_OVERFLOW %0d at the end", s));
    $display("tau overflow events per lane: %0d %0d %0d %0d %0d %0d", taus.lane_overflow[0], taus.lane_overflow[1],
             taus.lane_overflow[2], taus.lane_overflow[3], taus.lane_overflow[4], taus.lane_overflow[5]);
  endtask

  // Jet and tau latency of every event that left with a grid point
  task automatic check_latency_counts();
    int jet_events;
    int tau_events;
    jet_events = sb.events_kept(JetLatency);
    tau_events = sb.events_kept(TauLatency);
    $display("latency checks: %0d jet events of %0d and %0d tau events of %0d with a grid point, %0d events left, rst_n fell %0d times",
             jets.latency_checks, jet_events, taus.latency_checks, tau_events, sb.events_out, sb.rst_falls.size());
    if (jets.latency_checks != jet_events)
      finding($sformatf("jet latency checked on %0d events, %0d events with a grid point kept their jets",
                        jets.latency_checks, jet_events));
    if (taus.latency_checks != tau_events)
      finding($sformatf("tau latency checked on %0d events, %0d events with a grid point kept their taus",
                        taus.latency_checks, tau_events));
  endtask

  // Generated taus of each decay mode must reach the tau streams
  task automatic check_tau_decays();
    int generated;
    generated = 0;
    for (int s = 0; s < NLanes; s++) generated += lanes.generated[s];
    taus.print_decays();
    if (generated == 0) return;
    if (taus.found_words(`BRM_TAU_MODE_ONE) == 0) finding("no generated tau was found as a one-prong tau");
    if (taus.found_words(`BRM_TAU_MODE_ONE_PI0) == 0)
      finding("no generated tau was found as a one-prong tau with neutral pions");
    if (taus.found_three_prongs() == 0) finding("no generated tau was found as a three-prong tau");
  endtask

  // IRQ_STATUS reads and the irq pin against the model, once the drain has
  // shown every count, then the interrupt edges that the test met
  task automatic check_irq();
    string errors[$];
    string names[EdgeKinds];
    string line;
    int hits[EdgeKinds][3];
    sb.irq_collect();
    sb.irq.check(IrqFirstCycle, cycle, errors);
    foreach (errors[i]) if (i < 20) finding(errors[i]);
    if (errors.size() > 20) finding($sformatf("%0d more interrupt mismatches", errors.size() - 20));
    $display("interrupts: %0d IRQ_STATUS reads checked, and the irq pin in cycles %0d to %0d, where it changed %0d times",
             sb.irq.read_access.size(), IrqFirstCycle, cycle, sb.irq.pin_from.size() - 1);

    count_irq_edges(hits, (edge_source == EdgeOnTmErrors) ? IrqTmError : -1);
    names = '{"IRQ_STATUS reads", "W1C writes", "SOFT_RESET sets", "s_apb_presetn falls", "s_apb_presetn rises"};
    line = (edge_source == EdgeOnTmErrors) ? "interrupt edges at -1/0/+1 cycles from a TM_ERRORS landing:" :
        "interrupt edges at -1/0/+1 cycles from a landing:";
    foreach (names[k]) begin
      line = {line, $sformatf(" %s %0d/%0d/%0d", names[k], hits[k][0], hits[k][1], hits[k][2])};
      if (k < EdgeKinds - 1) line = {line, ","};
    end
    $display("%s", line);
    if (!edge_cases_required) return;
    foreach (hits[k, d])
      if (hits[k][d] == 0) finding($sformatf("no %s at %0d cycles from a landing", names[k], d - 1));
  endtask

  // A test name may end in a seed suffix (chip_soft_apb_reset_s2), so that runs
  // of one mode on several seeds write logs of their own
  function automatic string mode_of(string name);
    int n;
    n = name.len();
    for (int i = n - 1; i > 1; i--) begin
      if (name.getc(i) >= 8'h30 && name.getc(i) <= 8'h39) continue;
      if (i < n - 1 && name.getc(i) == 8'h73 && name.getc(i - 1) == 8'h5F) return name.substr(0, i - 2);
      break;
    end
    return name;
  endfunction

  initial begin
    bit [31:0] value;
    $assertoff;
    if (!$value$plusargs("test=%s", test)) test = "chip_random";
    mode = mode_of(test);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pileup=%d", pileup)) pileup = 40;
    if (!$value$plusargs("events=%d", n_events))
      n_events = (mode == "chip_reset") ? 480 : (mode == "chip_random" || mode == "chip_config" ||
                                                  mode == "chip_errors") ? 360 :
          (mode.substr(0, 7) == "chip_tm_") ? 96 : 3000;
    full = !$test$plusargs("nofull");
    process::self().srandom(seed);
    max_cycles = 40000 + 20 * longint'(n_events);

    apb = new();
    lanes = new(pileup, full);
    sb = new();
    jets = new(sb);
    taus = new(sb);
    cycle = 0;
    rst_n = 0;
    s_apb_presetn = 0;
    stage_rst_n = 0;
    stage_presetn = 0;
    $display("%s: seed %0d pileup %0d full %0d events %0d", test, seed, pileup, full, n_events);
    for (int s = 0; s < NLanes; s++)
      $display("lane %0d header offsets %p", s, lanes.gen[s].hdr_off);

    // Both resets together load the default configuration. The instance
    // checkers stay off until then, because the instance reset passes through
    // a register, so they see a random reset level and state before the first edge.
    ticks(10);
    $asserton;
    stage_rst_n   = 1;
    stage_presetn = 1;
    apb.start(0, RegId, 0, 0);
    apb_check(RegId, ChipId, '1, "ID in the first cycle after reset");
    apb_read(inst_reg(0, InstStatus), value);
    sb.parity0 = int'(value[0]);
    check_status("after reset");
    apb_check(RegLinkCone, 32'(`BRM_DEF_LINK_CONE), '1, "LINK_CONE default");
    apb_check(RegResThr + 16'd60, 32'd68, '1, "RES_THR 15 default");

    case (mode)
      "chip_random": run_random();
      "chip_config": run_config();
      "chip_reset": run_reset();
      "chip_errors": run_errors();
      "chip_soft_window": run_soft_window();
      "chip_soft_output": run_soft_output();
      "chip_commit_soft": run_commit_soft();
      "chip_reset_first": run_reset_first();
      "chip_spy": run_spy();
      "chip_spy_reset": run_spy_reset();
      "chip_soft_apb_reset": run_soft_apb_reset();
      "chip_irq_rst", "chip_irq_rst_short": run_irq_rst(mode == "chip_irq_rst_short");
      "chip_order_errors": run_order_errors();
      "chip_irq_tm": run_irq_tm();
      "chip_jet": run_jet();
      "chip_tau": run_tau();
      "chip_tm_packet": run_tm_packet();
      "chip_tm_relock": run_tm_late_lock(0, 0, "iu");
      "chip_tm_relock_marker": run_tm_late_lock(1, 0, "iu");
      "chip_tm_late_lock": run_tm_late_lock(0, 1, "iuv");
      "chip_tm_late_lock_marker": run_tm_late_lock(1, 1, "iuv");
      "chip_tm_late_lock_two": run_tm_late_lock(1, 1, "cur");
      "chip_tm_late_lock_long": run_tm_late_lock(0, 1, "l");
      "chip_tm_two_missing": run_tm_two_missing();
      "chip_tm_stray_header": run_tm_stray_header();
      "chip_tm_late_claim": run_tm_late_claim("a");
      "chip_tm_late_claim_run": run_tm_late_claim("b");
      "chip_tm_stray_copy": run_tm_stray_copy();
      "chip_tm_copy_after": run_tm_copy_after();
      default: $fatal(1, "unknown test %s", test);
    endcase
    check_jet_overflow();
    check_tau_overflow();
    check_irq();
    check_latency_counts();
    check_tau_decays();
    if (jets.errors != 0)
      finding($sformatf("%0d jet stream mismatches in %0d events, the first ones listed above", jets.errors,
                        jets.failed_events));
    if (taus.errors != 0)
      finding($sformatf("%0d tau stream mismatches in %0d events, the first ones listed above", taus.errors,
                        taus.failed_events));
    if (findings != 0) $fatal(1, "%0d checks failed, listed above", findings);

    if (sb.events_out == 0) $fatal(1, "no event was checked");
    if (jets.events == 0) $fatal(1, "no jet event was checked");
    if (taus.events == 0) $fatal(1, "no tau event was checked");
    $display("latency at the chip ports: %0d..%0d cycles from the grid point to beat 47",
             sb.latency_min, sb.latency_max);
    $display("events per lane: %0d %0d %0d %0d %0d %0d, flagged %0d, substituted %0d, truncated %0d, epoch parity 0/1 %0d/%0d",
             sb.lane_out[0], sb.lane_out[1], sb.lane_out[2], sb.lane_out[3], sb.lane_out[4],
             sb.lane_out[5], sb.events_flagged, sb.events_subst, sb.events_trunc,
             sb.parity_seen[0], sb.parity_seen[1]);
    $display("headers skipped by the lock rule %0d, commits %0d (longest %0d cycles), APB max wait %0d, TVALID in the first reset cycle %0d",
             skipped_headers, commits_done, commit_wait_max, apb.max_waits, tvalid_first_reset_cycle);
    if (sb.soft_sets != 0)
      $display("soft resets %0d, %0d of them in the four cycles before a delivered beat 47, %0d of those with counts of that event",
               sb.soft_sets, sb.soft_sets_late, sb.soft_sets_late_counted);
    $display("latency of the jet streams: %0d..%0d cycles from the grid point to jet beat 15, %0d jet events lost to rst_n",
             jets.latency_min, jets.latency_max, jets.events_lost);
    $display("latency of the tau streams: %0d..%0d cycles from the grid point to tau beat 7, %0d tau events lost to rst_n",
             taus.latency_min, taus.latency_max, taus.events_lost);
    taus.print_configurations();
    $display("TEST PASSED %s: %0d events checked on %0d lanes, latency %0d..%0d, %0d jet events checked (%0d with jets, %0d flagged, %0d with overflow, %0d depend on their epoch), %0d tau events checked (%0d taus, %0d flagged, %0d with overflow, %0d depend on their epoch), %0d register checks, %0d cycles",
             test, sb.events_out, NLanes, sb.latency_min, sb.latency_max, jets.events, jets.events_with_jets,
             jets.events_flagged, jets.events_overflow, jets.events_sensitive, taus.events, taus.taus_found,
             taus.events_flagged, taus.events_overflow, taus.events_sensitive, reg_checks, cycle);
    $finish;
  end

endmodule
`default_nettype wire
