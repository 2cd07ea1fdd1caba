`default_nettype none
// Jet lane unit testbench
`include "brm_defs.vh"

module tb_object_lane;

  import brm_jet_pkg::*;

  localparam int NStreams = `BRM_N_STREAMS;
  localparam int Beats = `BRM_JET_BEATS;
  localparam int TOutFirst = `BRM_JET_T_OUT_FIRST;
  localparam int Spacing = `BRM_EVENT_PERIOD;
  localparam int SectorW = `BRM_SECTOR_W;
  localparam int EtaSplit = `BRM_ETA_SPLIT;
  localparam int PtMax = (1 << `BRM_JET_CAND_PT_W) - 1;
  localparam bit [19:0] DefSeed = `BRM_DEF_JET_SEED;
  localparam bit [15:0] DefCone = `BRM_DEF_JET_CONE;
  localparam int ErrorBit = `BRM_FLAG_ERROR;
  localparam int EpochBit = `BRM_FLAG_EPOCH;
  localparam int MaxListed = 30;

  // Sections
  localparam int SecRandom = 0;
  localparam int SecSpacing = 1;
  localparam int SecCorner = 2;
  localparam int SecReset = 3;
  localparam int SecAccuracy = 4;
  localparam int NSections = 5;

  function automatic string section_name(int s);
    case (s)
      SecRandom: return "random";
      SecSpacing: return "spacing";
      SecCorner: return "corner";
      SecReset: return "reset";
      default: return "accuracy";
    endcase
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [NStreams*64-1:0] s_cand_tdata = '0;
  logic [NStreams-1:0] s_cand_tvalid = '0;
  logic [NStreams-1:0] s_cand_tlast = '0;
  logic [NStreams*48-1:0] s_cand_tuser = '0;
  logic [35:0] s_jet_cfg0 = '0;
  logic [35:0] s_jet_cfg1 = '0;
  wire [63:0] m_axis_jet_tdata;
  wire m_axis_jet_tvalid;
  wire m_axis_jet_tlast;
  wire [47:0] m_axis_jet_tuser;
  wire ev_jet_overflow;

  brm_object_lane u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_cand_tdata     (s_cand_tdata),
      .s_cand_tvalid    (s_cand_tvalid),
      .s_cand_tlast     (s_cand_tlast),
      .s_cand_tuser     (s_cand_tuser),
      .s_jet_cfg0       (s_jet_cfg0),
      .s_jet_cfg1       (s_jet_cfg1),
      .m_axis_jet_tdata (m_axis_jet_tdata),
      .m_axis_jet_tvalid(m_axis_jet_tvalid),
      .m_axis_jet_tlast (m_axis_jet_tlast),
      .m_axis_jet_tuser (m_axis_jet_tuser),
      .ev_jet_overflow  (ev_jet_overflow)
  );

  // Candidate event as the six streams send it
  class jet_event;
    bit [63:0] cand[NCand];
    bit [47:0] user[Beats][NStreams];
    string label;

    function new(string label = "");
      this.label = label;
      for (int c = 0; c < NCand; c++) cand[c] = '0;
    endfunction

    function void set_user(bit [31:0] id, bit [9:0] flags);
      for (int t = 0; t < Beats; t++) begin
        for (int p = 0; p < NStreams; p++) user[t][p] = {6'b0, flags, id};
      end
    endfunction

    function bit [31:0] id();
      return user[0][0][31:0];
    endfunction

    function bit parity();
      return user[0][0][32+EpochBit];
    endfunction

    function bit [9:0] flags();
      bit [9:0] all;
      all = '0;
      for (int t = 0; t < Beats; t++) begin
        for (int p = 0; p < NStreams; p++) all |= user[t][p][41:32];
      end
      return all;
    endfunction

    function int n_cand();
      int n;
      n = 0;
      for (int c = 0; c < NCand; c++) n += int'(cand[c][19:0] != 0);
      return n;
    endfunction
  endclass

  typedef struct {
    int pt;
    int eta;
    int phi;
  } particle_t;

  function automatic int tri_offset(int width);
    return $urandom_range(width, 0) - $urandom_range(width, 0);
  endfunction

  function automatic int wrap_phi(int phi);
    while (phi < -PhiHalf) phi += 2 * PhiHalf;
    while (phi > PhiHalf - 1) phi -= 2 * PhiHalf;
    return phi;
  endfunction

  // Candidate word with random type, charge and weight fields
  function automatic bit [63:0] cand_word(int pt, int eta, int phi);
    bit [63:0] word;
    int kind;
    kind = $urandom_range(5, 1);
    word = '0;
    word[19:0] = pt[19:0];
    word[30:20] = eta[10:0];
    word[41:31] = phi[10:0];
    word[44:42] = kind[2:0];
    word[45] = (kind <= 3) ? 1'($urandom) : 1'b0;
    word[55:46] = 10'($urandom);
    return word;
  endfunction

  // Events from jets and pile-up vertices
  class jet_generator;
    int pileup;
    particle_t parts[$];

    function new(int n_pileup);
      pileup = n_pileup;
    endfunction

    function void add(int pt, int eta, int phi);
      particle_t part;
      if (pt < 1) pt = 1;
      if (pt > PtMax) pt = PtMax;
      if (eta < -1024) eta = -1024;
      if (eta > 1023) eta = 1023;
      part.pt = pt;
      part.eta = eta;
      part.phi = wrap_phi(phi);
      parts.push_back(part);
    endfunction

    // Falling jet spectrum from 15 GeV, in units of 1/256 GeV
    function int jet_pt();
      int u;
      u = $urandom_range(1000, 1);
      return int'(15.0 * 256.0 / $sqrt(real'(u) / 1000.0));
    endfunction

    function void add_jet(int eta0, int phi0, int pt);
      int n;
      int width;
      int weight[$];
      longint total;
      n = 3 + pt / (10 * 256);
      if (n > 25) n = 25;
      width = $urandom_range(90, 15);
      total = 0;
      for (int i = 0; i < n; i++) begin
        int w;
        w = $urandom_range(1000, 1);
        weight.push_back(w * w);
        total += w * w;
      end
      for (int i = 0; i < n; i++) begin
        add(int'(longint'(pt) * weight[i] / total), eta0 + tri_offset(width), phi0 + tri_offset(width));
      end
    endfunction

    function void add_pileup();
      for (int v = 0; v < pileup; v++) begin
        int eta0;
        int phi0;
        eta0 = $urandom_range(1300, 0) - 650;
        phi0 = $urandom_range(2 * PhiHalf - 1, 0) - PhiHalf;
        repeat ($urandom_range(5, 1)) begin
          add(64 + (($urandom_range(767, 0) * $urandom_range(767, 0)) >> 9), eta0 + tri_offset(120),
              phi0 + tri_offset(120));
        end
      end
    endfunction

    function jet_event physics(int n_jets, string label);
      parts.delete();
      for (int j = 0; j < n_jets; j++) begin
        add_jet($urandom_range(1300, 0) - 650, $urandom_range(2 * PhiHalf - 1, 0) - PhiHalf, jet_pt());
      end
      add_pileup();
      return place(label);
    endfunction

    // Regions by position, each sorted by descending pT and cut to 16
    function jet_event place(string label);
      jet_event ev;
      particle_t region[NRegions][$];
      ev = new(label);
      foreach (parts[i]) begin
        int sector;
        int band;
        int r;
        int slot;
        sector = (parts[i].phi + PhiHalf) / SectorW;
        band = (parts[i].eta < -EtaSplit) ? 0 : (parts[i].eta < EtaSplit) ? 1 : 2;
        r = 3 * sector + band;
        slot = region[r].size();
        while (slot > 0 && region[r][slot-1].pt < parts[i].pt) slot--;
        region[r].insert(slot, parts[i]);
      end
      for (int r = 0; r < NRegions; r++) begin
        for (int i = 0; i < RegionSize && i < region[r].size(); i++) begin
          ev.cand[r*RegionSize+i] = cand_word(region[r][i].pt, region[r][i].eta, region[r][i].phi);
        end
      end
      return ev;
    endfunction
  endclass

  // Expected event and what the lane sent for it
  class jet_record;
    jet_event ev;
    int section;
    int number;
    int start;
    bit [19:0] jet_seed;
    bit [15:0] jet_cone;
    bit [63:0] jets[NJets];
    bit [47:0] tuser;
    bit [63:0] seen[NJets];
    int errors;
    int seeds;
    bit tie;
    bit wrap;
    bit saturated;
    int max_count;
  endclass

  typedef struct {
    int cycle;
    int beat;
    jet_record rec;
  } beat_t;

  // Timeline state
  int now = 0;
  bit reset_active = 1'b1;
  bit [35:0] cfg0 = {DefCone, DefSeed};
  bit [35:0] cfg1 = {DefCone, DefSeed};
  jet_event active;
  int active_beat;
  beat_t expect_q[$];
  int last_start = -1000;
  int event_count = 0;
  int section = SecRandom;

  // Results
  int launched[NSections];
  int checked[NSections];
  int passed[NSections];
  int beat_checks[NSections];
  int errors[NSections];
  int listed = 0;
  int idle_errors = 0;
  int stimulus_errors = 0;

  // Corners seen on checked events
  int seen_overflow = 0;
  int seen_saturated = 0;
  int seen_wrap = 0;
  int seen_full_cone = 0;
  int seen_tie = 0;
  int seen_empty = 0;
  int seen_flagged = 0;
  int seen_many_seeds = 0;
  int seen_moved_seeds = 0;
  int seen_parity1 = 0;
  int previous_seeds[NJets];

  int dump_fd = 0;
  int watchdog_limit = 1_000_000;
  int lost[NSections];

  covergroup jet_cg with function sample (
      bit has_overflow,
      bit has_saturated,
      bit has_wrap,
      bit has_full_cone,
      bit has_tie,
      bit is_empty,
      bit is_flagged,
      int n_seeds
  );
    cp_overflow: coverpoint has_overflow {bins seen = {1};}
    cp_saturated: coverpoint has_saturated {bins seen = {1};}
    cp_wrap: coverpoint has_wrap {bins seen = {1};}
    cp_full_cone: coverpoint has_full_cone {bins seen = {1};}
    cp_tie: coverpoint has_tie {bins seen = {1};}
    cp_empty: coverpoint is_empty {bins seen = {1};}
    cp_flagged: coverpoint is_flagged {bins seen = {1};}
    cp_seeds: coverpoint n_seeds {
      bins none = {0};
      bins few = {[1 : 13]};
      bins many = {[14 : 15]};
      bins all = {16};
    }
  endgroup

  jet_cg cg = new();

  function automatic void fail(string text);
    errors[section]++;
    if (listed < MaxListed) $display("ERROR %s cycle %0d: %s", section_name(section), now, text);
    listed++;
  endfunction

  // Expectation of an event whose beat 0 is driven in this cycle
  function automatic void launch(jet_event ev);
    jet_record rec;
    bit [35:0] cfg;
    rec = new();
    rec.ev = ev;
    rec.section = section;
    rec.number = launched[section];
    rec.start = now;
    cfg = ev.parity() ? cfg1 : cfg0;
    rec.jet_seed = cfg[19:0];
    rec.jet_cone = cfg[35:20];
    brm_jet_model::find(ev.cand, ev.id(), ev.flags(), rec.jet_seed, rec.jet_cone, rec.jets, rec.tuser);
    rec.seeds = brm_jet_model::last_seeds;
    rec.tie = brm_jet_model::last_tie;
    rec.wrap = brm_jet_model::last_wrap;
    rec.saturated = brm_jet_model::last_saturated;
    rec.max_count = brm_jet_model::last_max_count;
    if (rec.seeds >= 14) begin
      bit moved;
      moved = 1'b0;
      for (int k = 0; k < NJets; k++) moved |= previous_seeds[k] != brm_jet_model::last_seed_cand[k];
      seen_moved_seeds += int'(moved);
    end
    for (int k = 0; k < NJets; k++) previous_seeds[k] = brm_jet_model::last_seed_cand[k];

    if (now - last_start < Spacing) begin
      stimulus_errors++;
      $display("ERROR testbench: event at cycle %0d only %0d cycles after the last", now, now - last_start);
    end
    if (reset_active) begin
      stimulus_errors++;
      $display("ERROR testbench: event at cycle %0d starts in reset", now);
    end
    last_start = now;
    active = ev;
    active_beat = 0;
    launched[section]++;
    event_count++;
    for (int k = 0; k < NJets; k++) begin
      beat_t beat;
      beat.cycle = now + TOutFirst + k;
      beat.beat = k;
      beat.rec = rec;
      expect_q.push_back(beat);
    end
  endfunction

  // Every jet beat of a lost event is dropped at the first reset cycle.
  // The output registers still hold their beat in that cycle, because the
  // reset is synchronous.
  function automatic void reset_drop();
    while (expect_q.size() != 0 && expect_q[$].cycle > now) begin
      beat_t beat;
      beat = expect_q.pop_back();
      if (beat.beat == NJets - 1) lost[beat.rec.section]++;
    end
  endfunction

  function automatic void write_dump(jet_record rec);
    $fdisplay(dump_fd, "event %h %h %0d %0d", rec.ev.id(), rec.ev.flags(), rec.jet_seed, rec.jet_cone);
    for (int c = 0; c < NCand; c++) begin
      if (rec.ev.cand[c][19:0] != 0)
        $fdisplay(dump_fd, "cand %0d %0d %0d %0d", c, rec.ev.cand[c][19:0],
                  brm_jet_model::field_eta(rec.ev.cand[c]), brm_jet_model::field_phi(rec.ev.cand[c]));
    end
    for (int k = 0; k < NJets; k++) $fdisplay(dump_fd, "jet %0d %h", k, rec.seen[k]);
    $fdisplay(dump_fd, "end");
  endfunction

  function automatic void finish_record(jet_record rec);
    bit flagged;
    bit empty;
    bit full_cone;
    bit saturated;
    checked[rec.section]++;
    if (dump_fd != 0) write_dump(rec);
    if (rec.errors != 0) return;
    passed[rec.section]++;
    flagged = rec.tuser[32+ErrorBit];
    empty = rec.ev.n_cand() == 0 && rec.tuser[41:32] == 0;
    full_cone = rec.max_count == NCand;
    saturated = 1'b0;
    for (int k = 0; k < NJets; k++) saturated |= rec.jets[k][`BRM_JET_WSAT];
    seen_overflow += int'(rec.tuser[42]);
    seen_saturated += int'(saturated);
    seen_wrap += int'(rec.wrap);
    seen_full_cone += int'(full_cone);
    seen_tie += int'(rec.tie);
    seen_empty += int'(empty);
    seen_flagged += int'(flagged);
    seen_many_seeds += int'(rec.seeds >= 14);
    seen_parity1 += int'(rec.ev.parity());
    cg.sample(rec.tuser[42], saturated, rec.wrap, full_cone, rec.tie, empty, flagged, rec.seeds);
  endfunction

  // Output check of the current cycle
  function automatic void check_outputs();
    if (expect_q.size() != 0 && expect_q[0].cycle == now) begin
      beat_t beat;
      jet_record rec;
      bit [63:0] want;
      bit differs;
      beat = expect_q.pop_front();
      rec = beat.rec;
      want = rec.jets[beat.beat];
      rec.seen[beat.beat] = m_axis_jet_tdata;
      beat_checks[rec.section]++;
      differs = m_axis_jet_tvalid !== 1'b1 || m_axis_jet_tdata !== want ||
          m_axis_jet_tuser !== rec.tuser || m_axis_jet_tlast !== (beat.beat == NJets - 1) ||
          ev_jet_overflow !== (beat.beat == 0 && rec.tuser[42]);
      if (differs) begin
        rec.errors++;
        errors[rec.section]++;
        if (listed < MaxListed)
          $display(
              "ERROR %s event %0d (%s, beat 0 at %0d) jet %0d cycle %0d: expected data %h user %h last %0b overflow %0b, got valid %b data %h user %h last %b overflow %b",
              section_name(rec.section), rec.number, rec.ev.label, rec.start, beat.beat, now, want,
              rec.tuser, beat.beat == NJets - 1, beat.beat == 0 && rec.tuser[42], m_axis_jet_tvalid,
              m_axis_jet_tdata, m_axis_jet_tuser, m_axis_jet_tlast, ev_jet_overflow);
        listed++;
      end
      if (beat.beat == NJets - 1) finish_record(rec);
    end else if (m_axis_jet_tvalid !== 1'b0 || m_axis_jet_tlast !== 1'b0 || ev_jet_overflow !== 1'b0 ||
                 m_axis_jet_tdata !== '0 || m_axis_jet_tuser !== '0) begin
      idle_errors++;
      fail($sformatf("no jet beat expected, got valid %b data %h user %h last %b overflow %b",
                     m_axis_jet_tvalid, m_axis_jet_tdata, m_axis_jet_tuser, m_axis_jet_tlast,
                     ev_jet_overflow));
    end
  endfunction

  // One clock cycle: inputs for this cycle, then the outputs of this cycle
  task automatic step();
    @(negedge clk);
    rst_n = !reset_active;
    s_jet_cfg0 = cfg0;
    s_jet_cfg1 = cfg1;
    if (reset_active) begin
      active = null;
      last_start = -1000;
      reset_drop();
    end

    // Beats of the active event, other cycles carry junk with TVALID low
    if (active != null) begin
      for (int p = 0; p < NStreams; p++) begin
        s_cand_tdata[p*64+:64] = active.cand[48*p+active_beat];
        s_cand_tuser[p*48+:48] = active.user[active_beat][p];
      end
      s_cand_tvalid = '1;
      s_cand_tlast = (active_beat == Beats - 1) ? '1 : '0;
      active_beat++;
      if (active_beat == Beats) active = null;
    end else begin
      for (int p = 0; p < NStreams; p++) begin
        s_cand_tdata[p*64+:64] = {$urandom, $urandom};
        s_cand_tuser[p*48+:48] = {16'($urandom), 32'($urandom)};
      end
      s_cand_tvalid = '0;
      s_cand_tlast = '0;
    end

    #1;
    if (now > 0) check_outputs();
    now++;
    if (now > watchdog_limit) begin
      $display("TEST FAILED watchdog at cycle %0d", now);
      $fatal(1, "watchdog");
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  // Beat 0 in the next cycle, then wait for the next start
  task automatic send(jet_event ev, int gap = Spacing);
    launch(ev);
    idle(gap);
  endtask

  task automatic drain();
    while (expect_q.size() != 0) step();
    idle(8);
  endtask

  task automatic reset_for(int cycles);
    reset_active = 1'b1;
    idle(cycles);
    reset_active = 1'b0;
  endtask

  int pileup = 30;
  bit [31:0] next_id = 32'h0010_0000;
  jet_generator gen;

  function automatic bit [31:0] new_id();
    next_id += 6;
    return next_id;
  endfunction

  function automatic bit [35:0] random_cfg();
    bit [19:0] seed;
    bit [15:0] cone;
    seed = 20'($urandom_range(2560, 384));
    cone = 16'($urandom_range(9000, 900));
    return {cone, seed};
  endfunction

  // Random event of the busy mix, with some flagged ones
  function automatic jet_event random_event(bit allow_flags);
    jet_event ev;
    int shape;
    int n_jets;
    bit [9:0] flags;
    shape = $urandom_range(99, 0);
    n_jets = (shape < 25) ? $urandom_range(6, 0) : (shape < 60) ? $urandom_range(14, 7) :
        $urandom_range(26, 15);
    ev = gen.physics(n_jets, $sformatf("%0d jets", n_jets));
    flags = '0;
    flags[EpochBit] = 1'($urandom);
    if (allow_flags) begin
      int pick;
      pick = $urandom_range(99, 0);
      if (pick < 3) begin
        flags[8:1] = 8'($urandom);
        flags[ErrorBit] = 1'b1;
        ev.label = {ev.label, ", flagged"};
        if (pick == 0) begin
          for (int c = 0; c < NCand; c++) ev.cand[c] = '0;
          ev.label = {ev.label, " null"};
        end
      end else if (pick < 6) begin
        flags[`BRM_FLAG_TRUNC] = 1'b1;
        flags[`BRM_FLAG_PLAYBACK] = 1'($urandom);
        ev.label = {ev.label, ", truncated"};
      end
    end
    ev.set_user(new_id(), flags);
    return ev;
  endfunction

  // Sections

  task automatic run_random(int n_events, bit allow_flags, bit change_cfg);
    int change_in;
    int change_cycle;
    change_in = $urandom_range(20, 5);
    for (int n = 0; n < n_events; n++) begin
      jet_event ev;
      ev = random_event(allow_flags);
      launch(ev);

      // A bank is rewritten now and then, also inside an event of its parity.
      // Half of the rewrites fall in the cycle after beat 0 or in the next beat 0.
      change_cycle = -1;
      if (change_cfg && --change_in == 0) begin
        case ($urandom_range(3, 0))
          0: change_cycle = 0;
          1: change_cycle = Spacing - 1;
          default: change_cycle = $urandom_range(Spacing - 1, 0);
        endcase
        change_in = $urandom_range(20, 5);
      end
      for (int c = 0; c < Spacing; c++) begin
        step();
        if (c == change_cycle) begin
          if ($urandom_range(1, 0) != 0) cfg1 = random_cfg();
          else cfg0 = random_cfg();
        end
      end
    end
    drain();
  endtask

  task automatic run_spacing();
    // Random spacing
    for (int n = 0; n < 150; n++) send(random_event(1'b1), $urandom_range(200, Spacing));

    // One event alone after a long pause, then a relock at 61 cycles
    drain();
    idle(1000);
    send(random_event(1'b0), 700);
    for (int n = 0; n < 6; n++) send(random_event(1'b0), Spacing);
    send(random_event(1'b0), Spacing + 1);
    for (int n = 0; n < 6; n++) send(random_event(1'b0), Spacing);
    for (int n = 0; n < 20; n++) send(random_event(1'b0), (n % 2) ? Spacing + 1 : Spacing);
    drain();
  endtask

  function automatic void put(jet_event ev, int c, int pt, int eta, int phi);
    ev.cand[c] = cand_word(pt, eta, phi);
  endfunction

  function automatic int region_cand(int region, int index);
    return region * RegionSize + index;
  endfunction

  // Directed events, each checked for the corner it is built for
  function automatic void expect_corner(string what, bit hit);
    if (!hit) begin
      stimulus_errors++;
      $display("ERROR testbench: corner event '%s' misses its corner", what);
    end
  endfunction

  task automatic send_corner(jet_event ev, bit [19:0] seed, bit [15:0] cone, bit parity = 1'b0);
    if (parity) cfg1 = {cone, seed};
    else cfg0 = {cone, seed};
    if (ev.user[0][0] == '0) begin
      bit [9:0] flags;
      flags = '0;
      flags[EpochBit] = parity;
      ev.set_user(new_id(), flags);
    end
    send(ev);
  endtask

  task automatic run_corner();
    jet_event ev;
    jet_record rec;
    bit [9:0] flags;

    // Worked example of the jet finder description, seed in region 0
    ev = new("worked example");
    put(ev, region_cand(0, 0), 10240, 100, 715);
    put(ev, region_cand(15, 0), 7680, 90, -705);
    send_corner(ev, DefSeed, DefCone);
    rec = expect_q[$].rec;
    expect_corner(ev.label, rec.jets[0] == 64'h0000_00a9_a060_0118 && rec.wrap);

    // Jet across the phi wrap, constituents on both sides
    ev = new("jet across the phi wrap");
    gen.parts.delete();
    gen.add(60 * 256, 300, 716);
    for (int i = 0; i < 14; i++) gen.add($urandom_range(4000, 300), 300 + tri_offset(40), 716 + tri_offset(50));
    ev = gen.place(ev.label);
    send_corner(ev, DefSeed, DefCone, 1'b1);
    expect_corner(ev.label, expect_q[$].rec.wrap);

    // Seed on the four-region corner at the wrap (sectors 5 and 0, bands 0 and 1)
    gen.parts.delete();
    gen.add(80 * 256, -EtaSplit, -PhiHalf);
    for (int i = 0; i < 40; i++) begin
      gen.add($urandom_range(5000, 200), -EtaSplit + tri_offset(40), -PhiHalf + tri_offset(40));
    end
    ev = gen.place("seed on a four-region corner at the wrap");
    send_corner(ev, DefSeed, DefCone);
    expect_corner(ev.label, expect_q[$].rec.wrap && ev.cand[region_cand(1, 0)][19:0] == 80 * 256 &&
                  ev.cand[region_cand(0, 0)] != 0 && ev.cand[region_cand(15, 0)] != 0 &&
                  ev.cand[region_cand(16, 0)] != 0);

    // Every candidate of the event in one cone
    ev = new("288 candidates in one cone");
    for (int r = 0; r < NRegions; r++) begin
      for (int i = 0; i < RegionSize; i++) begin
        put(ev, region_cand(r, i), (r == 7 && i == 0) ? 200 * 256 : 50 * 256 - 100 * i - r, tri_offset(30),
            PhiHalf - 1 - $urandom_range(30, 0));
      end
    end
    send_corner(ev, DefSeed, DefCone, 1'b1);
    expect_corner(ev.label, expect_q[$].rec.max_count == NCand);

    // More than 16 seeds, isolated
    ev = new("24 isolated seeds");
    for (int j = 0; j < 24; j++) begin
      put(ev, region_cand(j % NRegions, j / NRegions), 40 * 256 - 256 * j, -600 + 240 * (j / 6),
          -700 + 240 * (j % 6));
    end
    send_corner(ev, DefSeed, DefCone);
    expect_corner(ev.label, expect_q[$].rec.tuser[42] && expect_q[$].rec.seeds == NJets);

    // Seeds of equal pT in different regions
    ev = new("equal seeds in four regions");
    put(ev, region_cand(11, 0), 30 * 256, 400, 100);
    put(ev, region_cand(2, 0), 30 * 256, 400, -500);
    put(ev, region_cand(3, 0), 30 * 256, -400, -300);
    put(ev, region_cand(17, 0), 30 * 256, 400, 600);
    put(ev, region_cand(17, 1), 30 * 256, 410, 610);
    put(ev, region_cand(9, 0), 30 * 256 - 1, -400, 100);
    send_corner(ev, DefSeed, DefCone);
    rec = expect_q[$].rec;
    expect_corner(ev.label, rec.tie && brm_jet_model::last_seed_cand[0] == region_cand(2, 0) &&
                  brm_jet_model::last_seed_cand[1] == region_cand(3, 0));

    // Tie between the two regions of one stream boundary, with a joint cone
    ev = new("equal seeds in one cone");
    put(ev, region_cand(4, 0), 45 * 256, 180, -200);
    put(ev, region_cand(5, 0), 45 * 256, 190, -205);
    put(ev, region_cand(5, 1), 2 * 256, 195, -210);
    send_corner(ev, DefSeed, DefCone);
    expect_corner(ev.label, expect_q[$].rec.tie && expect_q[$].rec.seeds == 1);

    // Empty event
    ev = new("empty event");
    send_corner(ev, DefSeed, DefCone);
    expect_corner(ev.label, expect_q[$].rec.seeds == 0);

    // Largest pT, saturated jet pT and the largest moments
    ev = new("saturated pT");
    for (int i = 0; i < 6; i++) put(ev, region_cand(6, i), PtMax, 700 + 20 * i, 10 - 3 * i);
    put(ev, region_cand(12, 0), PtMax, -500, 300);
    send_corner(ev, DefSeed, DefCone);
    expect_corner(ev.label, expect_q[$].rec.saturated);

    ev = new("largest positive moments");
    for (int r = 0; r < NRegions; r++) begin
      for (int i = 0; i < RegionSize; i++) put(ev, region_cand(r, i), PtMax, (r == 0 && i == 0) ? -800 : -545, 719);
    end
    send_corner(ev, 20'd1, 16'd65535);
    expect_corner(ev.label, expect_q[$].rec.max_count == NCand);

    ev = new("large negative moments across the wrap");
    for (int r = 0; r < NRegions; r++) begin
      for (int i = 0; i < RegionSize; i++) begin
        if (r == 0 && i == 0) put(ev, region_cand(r, i), PtMax, 800, -600);
        else put(ev, region_cand(r, i), PtMax, 620, 690);
      end
    end
    send_corner(ev, 20'd1, 16'd65535, 1'b1);
    expect_corner(ev.label, expect_q[$].rec.max_count == NCand);

    // Seed threshold: JET_SEED - 1 never seeds, JET_SEED does
    ev = new("candidate at JET_SEED - 1 alone");
    put(ev, region_cand(8, 0), 3000 - 1, 0, 0);
    put(ev, region_cand(8, 1), 100, 5, 5);
    send_corner(ev, 20'd3000, DefCone);
    expect_corner(ev.label, expect_q[$].rec.seeds == 0);

    ev = new("candidates at JET_SEED and JET_SEED - 1");
    put(ev, region_cand(8, 0), 3000 - 1, 0, 0);
    put(ev, region_cand(13, 0), 3000, 300, 300);
    send_corner(ev, 20'd3000, DefCone, 1'b1);
    expect_corner(ev.label, expect_q[$].rec.seeds == 1 && !expect_q[$].rec.tuser[42]);

    // Overflow decided by a leftover head at JET_SEED, not at JET_SEED - 1
    for (int leftover = 0; leftover < 2; leftover++) begin
      ev = new(leftover ? "leftover head at JET_SEED" : "leftover head at JET_SEED - 1");
      for (int j = 0; j < 16; j++) put(ev, region_cand(j, 0), 9000 - j, -600 + 70 * j, -700 + 85 * j);
      put(ev, region_cand(17, 0), leftover ? 3000 : 2999, 650, 0);
      send_corner(ev, 20'd3000, DefCone);
      expect_corner(ev.label, expect_q[$].rec.tuser[42] == leftover);
    end

    // JET_SEED 0 takes every candidate as a seed
    ev = new("JET_SEED 0");
    for (int i = 0; i < 30; i++) put(ev, region_cand(i % NRegions, i / NRegions), 30 - i, -600 + 40 * i, 500 - 35 * i);
    send_corner(ev, 20'd0, 16'd100);
    expect_corner(ev.label, expect_q[$].rec.tuser[42]);

    // JET_CONE 0 joins only candidates on the seed itself
    ev = new("JET_CONE 0");
    put(ev, region_cand(10, 0), 9000, 50, 100);
    put(ev, region_cand(10, 1), 800, 50, 100);
    put(ev, region_cand(10, 2), 700, 51, 100);
    put(ev, region_cand(10, 3), 600, 50, 99);
    put(ev, region_cand(11, 0), 500, 50, 100);
    send_corner(ev, 20'd512, 16'd0);
    expect_corner(ev.label, expect_q[$].rec.jets[0][46:38] == 3);

    // JET_CONE 65535 with distances at and past the clip
    ev = new("JET_CONE 65535 and the clip");
    put(ev, region_cand(9, 0), 20000, 0, 0);
    put(ev, region_cand(9, 1), 900, 255, 0);
    put(ev, region_cand(9, 2), 900, -255, 0);
    put(ev, region_cand(9, 3), 800, 0, 255);
    put(ev, region_cand(9, 4), 800, 0, -255);
    put(ev, region_cand(9, 5), 700, 180, 180);
    put(ev, region_cand(9, 6), 700, -256, 0);
    put(ev, region_cand(9, 7), 600, 300, 0);
    put(ev, region_cand(9, 8), 600, 512, 0);
    put(ev, region_cand(9, 9), 500, 0, 512);
    put(ev, region_cand(9, 10), 500, 0, -300);
    put(ev, region_cand(9, 11), 400, 255, 30);
    put(ev, region_cand(9, 12), 400, -768, 0);
    put(ev, region_cand(9, 13), 300, 0, 256);
    send_corner(ev, 20'd10000, 16'd65535, 1'b1);
    expect_corner(ev.label, expect_q[$].rec.jets[0][46:38] == 6);

    // Cone boundary, 50^2 + 50^2 = 70^2 + 10^2 = 5000
    ev = new("cone boundary");
    put(ev, region_cand(13, 0), 20000, -100, -100);
    put(ev, region_cand(13, 1), 900, -50, -50);
    put(ev, region_cand(13, 2), 900, -170, -110);
    put(ev, region_cand(13, 3), 800, -150, -49);
    put(ev, region_cand(13, 4), 800, -29, -100);
    put(ev, region_cand(13, 5), 800, -100, -171);
    send_corner(ev, DefSeed, 16'd5000);
    expect_corner(ev.label, expect_q[$].rec.jets[0][46:38] == 3);

    // Error flag on one later beat of one stream only
    ev = gen.physics(20, "error flag on stream 3 beat 37 only");
    flags = '0;
    ev.set_user(new_id(), flags);
    ev.user[37][3][32+ErrorBit] = 1'b1;
    ev.user[37][3][32+`BRM_FLAG_CRC] = 1'b1;
    send(ev);
    expect_corner(ev.label, expect_q[$].rec.tuser[41:32] == 10'h003 && expect_q[$].rec.jets[0] == 0);

    ev = gen.physics(20, "error flag on stream 0 beat 47 only");
    flags = '0;
    flags[EpochBit] = 1'b1;
    ev.set_user(new_id(), flags);
    ev.user[47][0][32+ErrorBit] = 1'b1;
    send(ev);

    // Other flags on one later beat change the TUSER only
    ev = gen.physics(12, "truncation flag on stream 5 beat 20 only");
    flags = '0;
    ev.set_user(new_id(), flags);
    ev.user[20][5][32+`BRM_FLAG_TRUNC] = 1'b1;
    send(ev);
    expect_corner(ev.label, expect_q[$].rec.jets[0] != 0);

    // The configuration is the one of the parity of beat 0
    cfg0 = {16'd2000, 20'd700};
    cfg1 = {16'd9000, 20'd4000};
    ev = gen.physics(14, "parity 1 on later beats only");
    flags = '0;
    ev.set_user(new_id(), flags);
    for (int t = 1; t < Beats; t++) begin
      for (int p = 0; p < NStreams; p++) ev.user[t][p][32+EpochBit] = 1'b1;
    end
    send(ev);
    expect_corner(ev.label, expect_q[$].rec.jet_seed == 700 && expect_q[$].rec.tuser[32+EpochBit]);

    // Configuration of the other parity rewritten around beat 0
    ev = gen.physics(14, "both banks rewritten after beat 0");
    flags = '0;
    flags[EpochBit] = 1'b1;
    ev.set_user(new_id(), flags);
    cfg0 = {16'd3000, 20'd900};
    launch(ev);
    step();
    cfg0 = {16'd7000, 20'd2000};
    cfg1 = {16'd1500, 20'd600};
    idle(Spacing - 1);
    ev = gen.physics(14, "own bank rewritten after beat 0");
    ev.set_user(new_id(), 10'h000);
    launch(ev);
    step();
    cfg0 = {16'd4000, 20'd1000};
    cfg1 = {16'd5000, 20'd1100};
    idle(Spacing - 1);
    drain();
    cfg0 = {DefCone, DefSeed};
    cfg1 = {DefCone, DefSeed};
  endtask

  task automatic run_reset();
    // Reset from jet beat 12 of one event through beats 4 to 20 of the capture of a later one
    for (int n = 0; n < 6; n++) send(random_event(1'b0), Spacing);
    launch(random_event(1'b0));
    idle(4);
    reset_for(17);
    send(random_event(1'b0), Spacing);
    for (int n = 0; n < 5; n++) send(random_event(1'b0), Spacing);
    drain();

    // One-cycle reset in a capture, with the two events before in their cone steps and sum
    for (int n = 0; n < 2; n++) send(random_event(1'b0), Spacing);
    launch(random_event(1'b0));
    idle(30);
    reset_for(1);
    send(random_event(1'b0), Spacing + 7);
    for (int n = 0; n < 4; n++) send(random_event(1'b0), Spacing);
    drain();

    // Reset with events in output, sum and cone steps, in the cycle of the next beat 0
    for (int n = 0; n < 3; n++) send(random_event(1'b0), Spacing);
    reset_for(3);
    send(random_event(1'b0), Spacing);
    for (int n = 0; n < 4; n++) send(random_event(1'b0), Spacing);
    drain();

    // Long reset over the output of several events, first event one cycle after the release
    for (int n = 0; n < 4; n++) send(random_event(1'b0), Spacing);
    idle(120);
    reset_for(200);
    idle(1);
    for (int n = 0; n < 5; n++) send(random_event(1'b0), Spacing);
    drain();
  endtask

  function automatic bit self_check();
    bit [63:0] cand[NCand];
    bit [63:0] jets[NJets];
    bit [47:0] tuser;
    bit [63:0] want;
    for (int c = 0; c < NCand; c++) cand[c] = '0;
    cand[0] = {22'd0, 11'd715, 11'd100, 20'd10240};
    cand[240] = {22'd0, 11'(-705), 11'd90, 20'd7680};
    brm_jet_model::find(cand, 32'h0000_0123, 10'h000, DefSeed, DefCone, jets, tuser);
    want = '0;
    want[`BRM_JET_WPT] = 16'd280;
    want[`BRM_JET_WETA] = 11'd96;
    want[`BRM_JET_WPHI] = 11'(-716);
    want[`BRM_JET_WCOUNT] = 9'd2;
    if (jets[0] !== want || tuser !== 48'h0000_0000_0123) begin
      $display("ERROR model: worked example gives jet %h TUSER %h, expected %h and 000000000123",
               jets[0], tuser, want);
      return 1'b0;
    end
    for (int k = 1; k < NJets; k++) if (jets[k] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void section_line(int s);
    $display("%s: %0d events launched, %0d checked, %0d passed, %0d jet beats, %0d errors",
             section_name(s), launched[s], checked[s], passed[s], beat_checks[s], errors[s]);
  endfunction

  initial begin
    string test;
    string dump_path;
    int seed;
    int n_events;
    int n_random;
    int total_errors;
    bit run_all;
    bit corners_ok;

    test = "all";
    void'($value$plusargs("test=%s", test));
    seed = 7;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("pileup=%d", pileup));
    n_events = 2000;
    void'($value$plusargs("events=%d", n_events));
    n_random = 3200;
    void'($value$plusargs("random_events=%d", n_random));
    void'($urandom(seed));
    gen = new(pileup);
    for (int k = 0; k < NJets; k++) previous_seeds[k] = -1;
    run_all = test == "all";

    if (!self_check()) begin
      $display("TEST FAILED model self-check");
      $fatal(1, "model self-check");
    end

    if (test == "accuracy") begin
      dump_path = "jet_dump.txt";
      void'($value$plusargs("jet_dump=%s", dump_path));
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "cannot open %s", dump_path);
    end
    watchdog_limit = 60 * (n_events + n_random) + 200_000;

    // Reset from a random state, first event right after it
    reset_for(10);

    if (run_all || test == "random") begin
      section = SecRandom;
      cfg0 = {DefCone, DefSeed};
      cfg1 = {16'd2800, 20'd768};
      run_random(n_random, 1'b1, 1'b1);
    end
    if (run_all || test == "spacing") begin
      section = SecSpacing;
      cfg0 = {DefCone, DefSeed};
      cfg1 = {16'd3600, 20'd1024};
      run_spacing();
    end
    if (run_all || test == "corner") begin
      section = SecCorner;
      run_corner();
    end
    if (run_all || test == "reset") begin
      section = SecReset;
      cfg0 = {DefCone, DefSeed};
      cfg1 = {16'd2800, 20'd768};
      run_reset();
    end
    if (test == "accuracy") begin
      section = SecAccuracy;
      cfg0 = {DefCone, DefSeed};
      cfg1 = {DefCone, DefSeed};
      run_random(n_events, 1'b0, 1'b0);
      $fclose(dump_fd);
    end

    total_errors = stimulus_errors;
    for (int s = 0; s < NSections; s++) begin
      if (launched[s] != 0) section_line(s);
      total_errors += errors[s];
      if (checked[s] != launched[s] - lost[s]) begin
        $display("ERROR %s: %0d events launched, %0d lost to resets, %0d checked", section_name(s),
                 launched[s], lost[s], checked[s]);
        total_errors++;
      end
    end
    $display("corners: overflow %0d, saturated %0d, wrap %0d, 288 in one cone %0d, tie %0d, empty %0d, flagged %0d, 14+ seeds %0d (%0d with moved seeds), parity 1 %0d",
             seen_overflow, seen_saturated, seen_wrap, seen_full_cone, seen_tie, seen_empty,
             seen_flagged, seen_many_seeds, seen_moved_seeds, seen_parity1);

    // Every corner must have been seen when all sections ran
    corners_ok = 1'b1;
    if (run_all) begin
      corners_ok = seen_overflow > 0 && seen_saturated > 0 && seen_wrap > 0 && seen_full_cone > 0 &&
          seen_tie > 0 && seen_empty > 0 && seen_flagged > 0 && seen_many_seeds >= 300 &&
          seen_parity1 > 0;
      if (!corners_ok) $display("ERROR corners missing");
    end

    if (total_errors == 0 && corners_ok && idle_errors == 0) begin
      $display("TEST PASSED object_lane: %0d events, %0d jet beats checked, %0d with 14 or more seeds, %0d overflow",
               event_count, beat_checks[0] + beat_checks[1] + beat_checks[2] + beat_checks[3] + beat_checks[4],
               seen_many_seeds, seen_overflow);
      $finish;
    end else begin
      $display("TEST FAILED object_lane: %0d errors, %0d unexpected beats", total_errors, idle_errors);
      $fatal(1, "object_lane failed");
    end
  end

endmodule
`default_nettype wire
