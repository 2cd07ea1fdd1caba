`default_nettype none
// Object lane unit testbench
`include "brm_defs.vh"

module tb_object_lane;

  import brm_jet_pkg::*;
  import brm_tau_pkg::brm_tau_model;
  import brm_tau_pkg::NTaus;
  import brm_tau_pkg::brm_tau_record_t;

  localparam int NStreams = `BRM_N_STREAMS;
  localparam int Beats = `BRM_JET_BEATS;
  localparam int TOutFirst = `BRM_JET_T_OUT_FIRST;
  localparam int TauOutFirst = `BRM_TAU_T_OUT_FIRST;
  localparam int Spacing = `BRM_EVENT_PERIOD;
  localparam int SectorW = `BRM_SECTOR_W;
  localparam int EtaSplit = `BRM_ETA_SPLIT;
  localparam int PtMax = (1 << `BRM_JET_CAND_PT_W) - 1;
  localparam int TauCfgW = `BRM_TAU_CFG_W;
  localparam int TauResetBeats[3] = '{0, 3, 7};
  localparam bit [19:0] DefSeed = `BRM_DEF_JET_SEED;
  localparam bit [15:0] DefCone = `BRM_DEF_JET_CONE;
  localparam bit [19:0] DefTauSeed = `BRM_TAU_SEED_DEFAULT;
  localparam bit [15:0] DefTauSignal = `BRM_TAU_SIGNAL_DEFAULT;
  localparam bit [15:0] DefTauIso = `BRM_TAU_ISO_DEFAULT;
  localparam bit [7:0] DefStripEta = `BRM_TAU_STRIP_ETA_DEFAULT;
  localparam bit [7:0] DefStripPhi = `BRM_TAU_STRIP_PHI_DEFAULT;
  localparam bit [7:0] DefIsoRel = `BRM_TAU_ISO_REL_DEFAULT;
  localparam int ErrorBit = `BRM_FLAG_ERROR;
  localparam int EpochBit = `BRM_FLAG_EPOCH;
  localparam int MaxListed = 30;
  localparam int MovedJetFloor = 300;
  localparam int MovedTauFloor = 300;

  // Candidate types
  localparam int Charged = `BRM_TYPE_CHARGED;
  localparam int Electron = `BRM_TYPE_ELECTRON;
  localparam int Muon = `BRM_TYPE_MUON;
  localparam int Neutral = `BRM_TYPE_NEUTRAL;
  localparam int Photon = `BRM_TYPE_PHOTON;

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
  logic [TauCfgW-1:0] s_tau_cfg0 = '0;
  logic [TauCfgW-1:0] s_tau_cfg1 = '0;
  wire [63:0] m_axis_jet_tdata;
  wire m_axis_jet_tvalid;
  wire m_axis_jet_tlast;
  wire [47:0] m_axis_jet_tuser;
  wire ev_jet_overflow;
  wire [63:0] m_axis_tau_tdata;
  wire m_axis_tau_tvalid;
  wire m_axis_tau_tlast;
  wire [47:0] m_axis_tau_tuser;
  wire ev_tau_overflow;

  brm_object_lane u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_cand_tdata     (s_cand_tdata),
      .s_cand_tvalid    (s_cand_tvalid),
      .s_cand_tlast     (s_cand_tlast),
      .s_cand_tuser     (s_cand_tuser),
      .s_jet_cfg0       (s_jet_cfg0),
      .s_jet_cfg1       (s_jet_cfg1),
      .s_tau_cfg0       (s_tau_cfg0),
      .s_tau_cfg1       (s_tau_cfg1),
      .m_axis_jet_tdata (m_axis_jet_tdata),
      .m_axis_jet_tvalid(m_axis_jet_tvalid),
      .m_axis_jet_tlast (m_axis_jet_tlast),
      .m_axis_jet_tuser (m_axis_jet_tuser),
      .ev_jet_overflow  (ev_jet_overflow),
      .m_axis_tau_tdata (m_axis_tau_tdata),
      .m_axis_tau_tvalid(m_axis_tau_tvalid),
      .m_axis_tau_tlast (m_axis_tau_tlast),
      .m_axis_tau_tuser (m_axis_tau_tuser),
      .ev_tau_overflow  (ev_tau_overflow)
  );

  // Candidate event as the six streams send it
  class lane_event;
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

  // A kind of 0 takes a random type and charge
  typedef struct {
    int pt;
    int eta;
    int phi;
    int kind;
    bit negative;
  } particle_t;

  function automatic int tri_offset(int width);
    return $urandom_range(width, 0) - $urandom_range(width, 0);
  endfunction

  function automatic int wrap_phi(int phi);
    while (phi < -PhiHalf) phi += 2 * PhiHalf;
    while (phi > PhiHalf - 1) phi -= 2 * PhiHalf;
    return phi;
  endfunction

  // Candidate word with a random weight field, and a random type and charge
  // unless given
  function automatic bit [63:0] cand_word(int pt, int eta, int phi, int kind = 0, bit negative = 1'b0);
    bit [63:0] word;
    if (kind == 0) begin
      kind = $urandom_range(5, 1);
      negative = (kind <= 3) ? 1'($urandom) : 1'b0;
    end
    word = '0;
    word[19:0] = pt[19:0];
    word[30:20] = eta[10:0];
    word[41:31] = phi[10:0];
    word[44:42] = kind[2:0];
    word[45] = negative;
    word[55:46] = 10'($urandom);
    return word;
  endfunction

  // Events from jets, hadronic tau decays and pile-up vertices
  class lane_generator;
    int pileup;
    int tau_percent;
    particle_t parts[$];

    function new(int n_pileup);
      pileup = n_pileup;
      tau_percent = 30;
    endfunction

    function void add(int pt, int eta, int phi, int kind = 0, bit negative = 1'b0);
      particle_t part;
      if (pt < 1) pt = 1;
      if (pt > PtMax) pt = PtMax;
      if (eta < -1024) eta = -1024;
      if (eta > 1023) eta = 1023;
      part.pt = pt;
      part.eta = eta;
      part.phi = wrap_phi(phi);
      part.kind = kind;
      part.negative = negative;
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

    // Visible products of a hadronic tau decay: one prong, one prong with
    // neutral pions as photons near the prong, or three prongs with a charge
    // sum of +1 or -1, and now and then photons beside the three
    function void add_tau(int eta0, int phi0, int pt, int mode);
      bit negative;
      int rest;
      negative = 1'($urandom);
      case (mode)
        0: add(pt, eta0, phi0, Charged, negative);
        1: begin
          int prong;
          prong = pt * $urandom_range(80, 35) / 100;
          add(prong, eta0, phi0, Charged, negative);
          rest = pt - prong;
          repeat ($urandom_range(2, 1)) begin
            int share;
            share = rest * $urandom_range(70, 30) / 100;
            add(share, eta0 + tri_offset(4), phi0 + tri_offset(16), Photon);
            rest -= share;
          end
        end
        default: begin
          int share[3];
          int odd;
          share[0] = pt * $urandom_range(60, 34) / 100;
          share[1] = (pt - share[0]) * $urandom_range(65, 35) / 100;
          share[2] = pt - share[0] - share[1];
          if ($urandom_range(3, 0) == 0) begin
            int photon;
            photon = share[2] / 2;
            share[2] -= photon;
            add(photon, eta0 + tri_offset(3), phi0 + tri_offset(12), Photon);
          end
          odd = $urandom_range(2, 0);
          for (int i = 0; i < 3; i++) begin
            add(share[i], eta0 + tri_offset(8), phi0 + tri_offset(8), Charged,
                (i == odd) ? !negative : negative);
          end
        end
      endcase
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

    function lane_event physics(int n_jets, string label);
      parts.delete();
      for (int j = 0; j < n_jets; j++) begin
        int eta0;
        int phi0;
        eta0 = $urandom_range(1300, 0) - 650;
        phi0 = $urandom_range(2 * PhiHalf - 1, 0) - PhiHalf;
        if ($urandom_range(99, 0) < tau_percent) add_tau(eta0, phi0, jet_pt(), $urandom_range(2, 0));
        else add_jet(eta0, phi0, jet_pt());
      end
      add_pileup();
      return place(label);
    endfunction

    // Regions by position, each sorted by descending pT and cut to 16
    function lane_event place(string label);
      lane_event ev;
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
          ev.cand[r*RegionSize+i] = cand_word(region[r][i].pt, region[r][i].eta, region[r][i].phi,
                                              region[r][i].kind, region[r][i].negative);
        end
      end
      return ev;
    endfunction
  endclass

  // Expected event and what the lane sent for it
  class lane_record;
    lane_event ev;
    int section;
    int number;
    int start;
    int pending;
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
    bit moved;

    // Taus
    bit [TauCfgW-1:0] tau_cfg;
    bit [63:0] taus[NTaus];
    bit [47:0] tau_tuser;
    bit [63:0] tau_seen[NTaus];
    int tau_seeds;
    int tau_seed_cand[NTaus];
    bit tau_tie;
    bit tau_tie_halves;
    bit tau_wrap;
    bit tau_saturated;
    bit tau_iso_saturated;
    bit tau_iso_boundary;
    bit [5:0] tau_modes;
    bit tau_isolated;
    bit tau_not_isolated;
    bit tau_moved;
    brm_tau_record_t tau_records[NTaus];
  endclass

  typedef struct {
    int cycle;
    int beat;
    lane_record rec;
  } beat_t;

  // Timeline state
  int now = 0;
  bit reset_active = 1'b1;
  bit [35:0] cfg0 = {DefCone, DefSeed};
  bit [35:0] cfg1 = {DefCone, DefSeed};
  bit [TauCfgW-1:0] tau_cfg0 = brm_tau_model::default_cfg();
  bit [TauCfgW-1:0] tau_cfg1 = brm_tau_model::default_cfg();
  lane_event active;
  lane_record last_rec;
  int active_beat;
  beat_t expect_q[$];
  beat_t tau_q[$];
  int last_start = -1000;
  int event_count = 0;
  int section = SecRandom;
  bit stop_on_error = 1'b0;

  // Results
  int launched[NSections];
  int checked[NSections];
  int passed[NSections];
  int beat_checks[NSections];
  int tau_beat_checks[NSections];
  int tau_words[NSections];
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

  // Tau corners seen on checked events
  int seen_tau_overflow = 0;
  int seen_tau_saturated = 0;
  int seen_tau_iso_saturated = 0;
  int seen_tau_wrap = 0;
  int seen_tau_tie = 0;
  int seen_tau_tie_halves = 0;
  int seen_tau_iso_boundary = 0;
  int seen_tau_isolated = 0;
  int seen_tau_not_isolated = 0;
  int seen_tau_full = 0;
  int seen_tau_moved = 0;
  int seen_tau_mode[6];
  int previous_tau_seeds[NTaus];

  int dump_fd = 0;
  int tau_dump_fd = 0;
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

  covergroup tau_cg with function sample (
      bit has_overflow,
      bit has_saturated,
      bit has_iso_saturated,
      bit has_wrap,
      bit has_tie,
      bit has_iso_boundary,
      bit moved,
      bit [5:0] modes,
      int n_seeds
  );
    cp_overflow: coverpoint has_overflow {bins seen = {1};}
    cp_saturated: coverpoint has_saturated {bins seen = {1};}
    cp_iso_saturated: coverpoint has_iso_saturated {bins seen = {1};}
    cp_wrap: coverpoint has_wrap {bins seen = {1};}
    cp_tie: coverpoint has_tie {bins seen = {1};}
    cp_iso_boundary: coverpoint has_iso_boundary {bins seen = {1};}
    cp_moved: coverpoint moved {bins seen = {1};}
    cp_mode_other: coverpoint modes[0] {bins seen = {1};}
    cp_mode_one: coverpoint modes[1] {bins seen = {1};}
    cp_mode_one_pi0: coverpoint modes[2] {bins seen = {1};}
    cp_mode_two: coverpoint modes[3] {bins seen = {1};}
    cp_mode_three: coverpoint modes[4] {bins seen = {1};}
    cp_mode_three_pi0: coverpoint modes[5] {bins seen = {1};}
    cp_seeds: coverpoint n_seeds {
      bins none = {0};
      bins few = {[1 : 7]};
      bins all = {8};
    }
  endgroup

  jet_cg cg = new();
  tau_cg tcg = new();

  // A run under +stop_on_error ends at its first error
  function automatic void stop_check();
    if (stop_on_error) begin
      $display("TEST FAILED object_lane: stopped at the first error");
      $fatal(1, "object_lane failed");
    end
  endfunction

  function automatic void fail(string text);
    errors[section]++;
    if (listed < MaxListed) $display("ERROR %s cycle %0d: %s", section_name(section), now, text);
    listed++;
    stop_check();
  endfunction

  // Expectation of an event whose beat 0 is driven in this cycle
  function automatic void launch(lane_event ev);
    lane_record rec;
    bit [35:0] cfg;
    rec = new();
    last_rec = rec;
    rec.ev = ev;
    rec.section = section;
    rec.number = launched[section];
    rec.start = now;
    rec.pending = NJets + NTaus;
    cfg = ev.parity() ? cfg1 : cfg0;
    rec.jet_seed = cfg[19:0];
    rec.jet_cone = cfg[35:20];
    brm_jet_model::find(ev.cand, ev.id(), ev.flags(), rec.jet_seed, rec.jet_cone, rec.jets, rec.tuser);
    rec.seeds = brm_jet_model::last_seeds;
    rec.tie = brm_jet_model::last_tie;
    rec.wrap = brm_jet_model::last_wrap;
    rec.saturated = brm_jet_model::last_saturated;
    rec.max_count = brm_jet_model::last_max_count;

    // Sixteen seeds, 60 cycles after an event with sixteen seeds, and every
    // seed at another candidate than the same step of that event
    rec.moved = rec.seeds == NJets && now - last_start == Spacing;
    for (int k = 0; k < NJets; k++) begin
      rec.moved &= previous_seeds[k] >= 0 && previous_seeds[k] != brm_jet_model::last_seed_cand[k];
      previous_seeds[k] = brm_jet_model::last_seed_cand[k];
    end

    // Taus of the same event
    rec.tau_cfg = ev.parity() ? tau_cfg1 : tau_cfg0;
    brm_tau_model::build(ev.cand, ev.id(), ev.flags(), rec.tau_cfg, rec.taus, rec.tau_tuser);
    rec.tau_seeds = brm_tau_model::last_seeds;
    rec.tau_tie = brm_tau_model::last_tie;
    rec.tau_tie_halves = brm_tau_model::last_tie_halves;
    rec.tau_wrap = brm_tau_model::last_wrap;
    rec.tau_saturated = brm_tau_model::last_saturated;
    rec.tau_iso_saturated = brm_tau_model::last_iso_saturated;
    rec.tau_iso_boundary = brm_tau_model::last_iso_boundary;
    rec.tau_modes = brm_tau_model::last_modes;
    for (int k = 0; k < NTaus; k++) begin
      rec.tau_seed_cand[k] = brm_tau_model::last_seed_cand[k];
      rec.tau_records[k] = brm_tau_model::last_records[k];
      if (rec.taus[k] != 0) begin
        rec.tau_isolated |= rec.taus[k][`BRM_TAU_WISOLATED];
        rec.tau_not_isolated |= !rec.taus[k][`BRM_TAU_WISOLATED];
      end
    end

    // Eight seeds, each at another candidate than the same step of the event before
    rec.tau_moved = rec.tau_seeds == NTaus;
    for (int k = 0; k < NTaus; k++) begin
      rec.tau_moved &= previous_tau_seeds[k] >= 0 && previous_tau_seeds[k] != rec.tau_seed_cand[k];
      previous_tau_seeds[k] = rec.tau_seed_cand[k];
    end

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
    for (int k = 0; k < NTaus; k++) begin
      beat_t beat;
      beat.cycle = now + TauOutFirst + k;
      beat.beat = k;
      beat.rec = rec;
      tau_q.push_back(beat);
    end
  endfunction

  // Every jet and tau beat of a lost event is dropped at the first reset
  // cycle. The output registers still hold their beat in that cycle, because
  // the reset is synchronous. The last jet beat of an event is its last beat.
  function automatic void reset_drop();
    while (expect_q.size() != 0 && expect_q[$].cycle > now) begin
      beat_t beat;
      beat = expect_q.pop_back();
      if (beat.beat == NJets - 1) lost[beat.rec.section]++;
    end
    while (tau_q.size() != 0 && tau_q[$].cycle > now) void'(tau_q.pop_back());
  endfunction

  function automatic void write_dump(lane_record rec);
    $fdisplay(dump_fd, "event %h %h %0d %0d", rec.ev.id(), rec.ev.flags(), rec.jet_seed, rec.jet_cone);
    for (int c = 0; c < NCand; c++) begin
      if (rec.ev.cand[c][19:0] != 0)
        $fdisplay(dump_fd, "cand %0d %0d %0d %0d", c, rec.ev.cand[c][19:0],
                  brm_jet_model::field_eta(rec.ev.cand[c]), brm_jet_model::field_phi(rec.ev.cand[c]));
    end
    for (int k = 0; k < NJets; k++) $fdisplay(dump_fd, "jet %0d %h", k, rec.seen[k]);
    $fdisplay(dump_fd, "end");
  endfunction

  function automatic void write_tau_dump(lane_record rec);
    $fdisplay(tau_dump_fd, "event %h %h %0d %0d %0d %0d %0d %0d", rec.ev.id(), rec.ev.flags(),
              rec.tau_cfg[`BRM_TAU_CFG_SEED], rec.tau_cfg[`BRM_TAU_CFG_SIGNAL],
              rec.tau_cfg[`BRM_TAU_CFG_ISO], rec.tau_cfg[`BRM_TAU_CFG_STRIP_ETA],
              rec.tau_cfg[`BRM_TAU_CFG_STRIP_PHI], rec.tau_cfg[`BRM_TAU_CFG_ISO_REL]);
    for (int c = 0; c < NCand; c++) begin
      if (rec.ev.cand[c][19:0] != 0)
        $fdisplay(tau_dump_fd, "cand %0d %0d %0d %0d %0d %0d", c, rec.ev.cand[c][19:0],
                  brm_jet_model::field_eta(rec.ev.cand[c]), brm_jet_model::field_phi(rec.ev.cand[c]),
                  rec.ev.cand[c][44:42], rec.ev.cand[c][45]);
    end
    for (int k = 0; k < NTaus; k++) $fdisplay(tau_dump_fd, "tau %0d %h", k, rec.tau_seen[k]);
    $fdisplay(tau_dump_fd, "end");
  endfunction

  // Counts of an event once its last jet and tau beats are checked
  function automatic void finish_record(lane_record rec);
    bit flagged;
    bit empty;
    bit full_cone;
    bit saturated;
    checked[rec.section]++;
    if (dump_fd != 0) write_dump(rec);
    if (tau_dump_fd != 0) write_tau_dump(rec);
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
    seen_moved_seeds += int'(rec.moved);
    seen_parity1 += int'(rec.ev.parity());
    cg.sample(rec.tuser[42], saturated, rec.wrap, full_cone, rec.tie, empty, flagged, rec.seeds);

    seen_tau_overflow += int'(rec.tau_tuser[42]);
    seen_tau_saturated += int'(rec.tau_saturated);
    seen_tau_iso_saturated += int'(rec.tau_iso_saturated);
    seen_tau_wrap += int'(rec.tau_wrap);
    seen_tau_tie += int'(rec.tau_tie);
    seen_tau_tie_halves += int'(rec.tau_tie_halves);
    seen_tau_iso_boundary += int'(rec.tau_iso_boundary);
    seen_tau_isolated += int'(rec.tau_isolated);
    seen_tau_not_isolated += int'(rec.tau_not_isolated);
    seen_tau_full += int'(rec.tau_seeds == NTaus);
    seen_tau_moved += int'(rec.tau_moved);
    for (int m = 0; m < 6; m++) seen_tau_mode[m] += int'(rec.tau_modes[m]);
    tcg.sample(rec.tau_tuser[42], rec.tau_saturated, rec.tau_iso_saturated, rec.tau_wrap, rec.tau_tie,
               rec.tau_iso_boundary, rec.tau_moved, rec.tau_modes, rec.tau_seeds);
  endfunction

  function automatic void beat_done(lane_record rec);
    if (--rec.pending == 0) finish_record(rec);
  endfunction

  // Jet stream in the current cycle
  function automatic void check_jet();
    if (expect_q.size() != 0 && expect_q[0].cycle == now) begin
      beat_t beat;
      lane_record rec;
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
        stop_check();
      end
      beat_done(rec);
    end else if (m_axis_jet_tvalid !== 1'b0 || m_axis_jet_tlast !== 1'b0 || ev_jet_overflow !== 1'b0 ||
                 m_axis_jet_tdata !== '0 || m_axis_jet_tuser !== '0) begin
      idle_errors++;
      fail($sformatf("no jet beat expected, got valid %b data %h user %h last %b overflow %b",
                     m_axis_jet_tvalid, m_axis_jet_tdata, m_axis_jet_tuser, m_axis_jet_tlast,
                     ev_jet_overflow));
    end
  endfunction

  function automatic int charge_of(bit [63:0] word);
    return int'(word[`BRM_TAU_WCHARGE]) - (word[48] ? 16 : 0);
  endfunction

  function automatic string tau_text(bit [63:0] word);
    if (word == 0) return "null";
    return $sformatf("pT %0d eta %0d phi %0d mode %0d prongs %0d charge %0d iso %0d isolated %0b saturated %0b",
                     word[`BRM_TAU_WPT], brm_jet_model::field_eta(word << 4), brm_jet_model::field_phi(word << 4),
                     word[`BRM_TAU_WMODE], word[`BRM_TAU_WPRONGS], charge_of(word),
                     word[`BRM_TAU_WISO], word[`BRM_TAU_WISOLATED], word[`BRM_TAU_WSAT]);
  endfunction

  // Tau stream in the current cycle
  function automatic void check_tau();
    if (tau_q.size() != 0 && tau_q[0].cycle == now) begin
      beat_t beat;
      lane_record rec;
      bit [63:0] want;
      bit differs;
      beat = tau_q.pop_front();
      rec = beat.rec;
      want = rec.taus[beat.beat];
      rec.tau_seen[beat.beat] = m_axis_tau_tdata;
      tau_beat_checks[rec.section]++;
      tau_words[rec.section] += int'(want != 0);
      differs = m_axis_tau_tvalid !== 1'b1 || m_axis_tau_tdata !== want ||
          m_axis_tau_tuser !== rec.tau_tuser || m_axis_tau_tlast !== (beat.beat == NTaus - 1) ||
          ev_tau_overflow !== (beat.beat == 0 && rec.tau_tuser[42]);
      if (differs) begin
        rec.errors++;
        errors[rec.section]++;
        if (listed < MaxListed) begin
          $display(
              "ERROR %s event %0d (%s, beat 0 at %0d) tau %0d cycle %0d: expected data %h user %h last %0b overflow %0b, got valid %b data %h user %h last %b overflow %b",
              section_name(rec.section), rec.number, rec.ev.label, rec.start, beat.beat, now, want,
              rec.tau_tuser, beat.beat == NTaus - 1, beat.beat == 0 && rec.tau_tuser[42],
              m_axis_tau_tvalid, m_axis_tau_tdata, m_axis_tau_tuser, m_axis_tau_tlast, ev_tau_overflow);
          $display("  expected %s", tau_text(want));
          $display("  got      %s", tau_text(m_axis_tau_tdata));
        end
        listed++;
        stop_check();
      end
      beat_done(rec);
    end else if (m_axis_tau_tvalid !== 1'b0 || m_axis_tau_tlast !== 1'b0 || ev_tau_overflow !== 1'b0 ||
                 m_axis_tau_tdata !== '0 || m_axis_tau_tuser !== '0) begin
      idle_errors++;
      fail($sformatf("no tau beat expected, got valid %b data %h user %h last %b overflow %b",
                     m_axis_tau_tvalid, m_axis_tau_tdata, m_axis_tau_tuser, m_axis_tau_tlast,
                     ev_tau_overflow));
    end
  endfunction

  // One clock cycle: inputs for this cycle, then the outputs of this cycle
  task automatic step();
    @(negedge clk);
    rst_n = !reset_active;
    s_jet_cfg0 = cfg0;
    s_jet_cfg1 = cfg1;
    s_tau_cfg0 = tau_cfg0;
    s_tau_cfg1 = tau_cfg1;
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
    if (now > 0) begin
      check_jet();
      check_tau();
    end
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
  task automatic send(lane_event ev, int gap = Spacing);
    launch(ev);
    idle(gap);
  endtask

  task automatic drain();
    while (expect_q.size() != 0 || tau_q.size() != 0) step();
    idle(8);
  endtask

  task automatic reset_for(int cycles);
    reset_active = 1'b1;
    idle(cycles);
    reset_active = 1'b0;
  endtask

  int pileup = 30;
  bit [31:0] next_id = 32'h0010_0000;
  lane_generator gen;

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

  function automatic bit [TauCfgW-1:0] random_tau_cfg();
    return brm_tau_model::pack_cfg(20'($urandom_range(5120, 384)), 16'($urandom_range(2000, 100)),
                                   16'($urandom_range(20000, 1500)), 8'($urandom_range(12, 0)),
                                   8'($urandom_range(40, 4)), 8'($urandom_range(255, 0)));
  endfunction

  // Random event of the busy mix, with some flagged ones
  function automatic lane_event random_event(bit allow_flags);
    lane_event ev;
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
      lane_event ev;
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
          if ($urandom_range(1, 0) != 0) begin
            cfg1 = random_cfg();
            tau_cfg1 = random_tau_cfg();
          end else begin
            cfg0 = random_cfg();
            tau_cfg0 = random_tau_cfg();
          end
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

  function automatic void put(lane_event ev, int c, int pt, int eta, int phi);
    ev.cand[c] = cand_word(pt, eta, phi);
  endfunction

  function automatic void put_as(lane_event ev, int c, int pt, int eta, int phi, int kind,
                                 bit negative = 1'b0);
    ev.cand[c] = cand_word(pt, eta, phi, kind, negative);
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

  task automatic send_corner(lane_event ev, bit [19:0] seed, bit [15:0] cone, bit parity = 1'b0);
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

  task automatic send_tau(lane_event ev, bit [TauCfgW-1:0] cfg, bit parity = 1'b0);
    if (parity) tau_cfg1 = cfg;
    else tau_cfg0 = cfg;
    send_corner(ev, DefSeed, DefCone, parity);
  endtask

  task automatic run_corner();
    lane_event ev;
    lane_record rec;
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
    expect_corner(ev.label, last_rec.seeds == 0 && last_rec.tau_seeds == 0 && last_rec.tau_tuser == last_rec.tuser);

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

    // Error flag on one later beat of one stream only, on events that would
    // otherwise overflow both the jets and the taus
    cfg0 = {DefCone, DefSeed};
    cfg1 = {DefCone, DefSeed};
    ev = busy_event("error flag on stream 3 beat 37 only", 1'b0);
    ev.user[37][3][32+ErrorBit] = 1'b1;
    ev.user[37][3][32+`BRM_FLAG_CRC] = 1'b1;
    send(ev);
    expect_corner(ev.label, last_rec.tuser[41:32] == 10'h003 && last_rec.jets[0] == 0 &&
                  last_rec.tau_tuser == last_rec.tuser && last_rec.taus[0] == 0);

    ev = busy_event("error flag on stream 0 beat 47 only", 1'b1);
    ev.user[47][0][32+ErrorBit] = 1'b1;
    send(ev);
    expect_corner(ev.label, last_rec.tau_seeds == 0 && !last_rec.tau_tuser[42] && !last_rec.tuser[42]);

    // Other flags on one later beat change the TUSER only
    ev = gen.physics(12, "truncation flag on stream 5 beat 20 only");
    flags = '0;
    ev.set_user(new_id(), flags);
    ev.user[20][5][32+`BRM_FLAG_TRUNC] = 1'b1;
    send(ev);
    expect_corner(ev.label, last_rec.jets[0] != 0 && last_rec.taus[0] != 0 &&
                  last_rec.tau_tuser[41:32] == 10'h080);

    // The configuration is the one of the parity of beat 0
    cfg0 = {16'd2000, 20'd700};
    cfg1 = {16'd9000, 20'd4000};
    tau_cfg0 = brm_tau_model::pack_cfg(20'd900, 16'd300, 16'd3000, 8'd3, 8'd12, 8'd40);
    tau_cfg1 = brm_tau_model::pack_cfg(20'd4500, 16'd1200, 16'd12000, 8'd9, 8'd35, 8'd150);
    ev = gen.physics(14, "parity 1 on later beats only");
    flags = '0;
    ev.set_user(new_id(), flags);
    for (int t = 1; t < Beats; t++) begin
      for (int p = 0; p < NStreams; p++) ev.user[t][p][32+EpochBit] = 1'b1;
    end
    send(ev);
    expect_corner(ev.label, last_rec.jet_seed == 700 && last_rec.tuser[32+EpochBit] &&
                  last_rec.tau_cfg[`BRM_TAU_CFG_SEED] == 900);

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
    tau_cfg0 = random_tau_cfg();
    tau_cfg1 = random_tau_cfg();
    idle(Spacing - 1);
    ev = gen.physics(14, "own bank rewritten after beat 0");
    ev.set_user(new_id(), 10'h000);
    launch(ev);
    step();
    cfg0 = {16'd4000, 20'd1000};
    cfg1 = {16'd5000, 20'd1100};
    tau_cfg0 = random_tau_cfg();
    tau_cfg1 = random_tau_cfg();
    idle(Spacing - 1);
    drain();
    cfg0 = {DefCone, DefSeed};
    cfg1 = {DefCone, DefSeed};
    tau_cfg0 = brm_tau_model::default_cfg();
    tau_cfg1 = brm_tau_model::default_cfg();

    run_tau_corner();
  endtask

  // Random event that overflows both the jets and the taus while unflagged
  function automatic lane_event busy_event(string label, bit parity);
    lane_event ev;
    bit [9:0] flags;
    bit [63:0] jets[NJets];
    bit [63:0] taus[NTaus];
    bit [47:0] tuser;
    bit [47:0] tau_tuser;
    bit [35:0] cfg;
    flags = '0;
    flags[EpochBit] = parity;
    cfg = parity ? cfg1 : cfg0;
    for (int attempt = 0; attempt < 50; attempt++) begin
      ev = gen.physics(26, label);
      brm_jet_model::find(ev.cand, 32'h0, flags, cfg[19:0], cfg[35:20], jets, tuser);
      brm_tau_model::build(ev.cand, 32'h0, flags, parity ? tau_cfg1 : tau_cfg0, taus, tau_tuser);
      if (tuser[42] && tau_tuser[42]) break;
    end
    if (!tuser[42] || !tau_tuser[42]) begin
      stimulus_errors++;
      $display("ERROR testbench: no event for '%s' overflows the jets and the taus", label);
    end
    ev.set_user(new_id(), flags);
    return ev;
  endfunction

  function automatic bit [63:0] tau_word(int pt, int eta, int phi, int mode, int prongs, int charge,
                                         int iso, bit isolated, bit saturated);
    bit [63:0] word;
    word = '0;
    word[`BRM_TAU_WPT] = pt[15:0];
    word[`BRM_TAU_WETA] = eta[10:0];
    word[`BRM_TAU_WPHI] = phi[10:0];
    word[`BRM_TAU_WMODE] = mode[2:0];
    word[`BRM_TAU_WPRONGS] = prongs[3:0];
    word[`BRM_TAU_WCHARGE] = charge[3:0];
    word[`BRM_TAU_WISO] = iso[12:0];
    word[`BRM_TAU_WISOLATED] = isolated;
    word[`BRM_TAU_WSAT] = saturated;
    return word;
  endfunction

  // Nine or ten isolated tau seeds in shuffled regions, each behind up to two
  // non-charged candidates of higher pT (a muon, then a photon), so the seeds
  // of one step move from one event to the next
  function automatic lane_event seed_grid_event(string label);
    lane_event ev;
    int regions[NRegions];
    int n_seeds;
    int pt;
    ev = new(label);
    for (int r = 0; r < NRegions; r++) regions[r] = r;
    regions.shuffle();
    n_seeds = $urandom_range(10, 9);
    pt = 60000;
    for (int i = 0; i < n_seeds; i++) begin
      int r;
      int eta;
      int phi;
      int ahead;
      r = regions[i];
      eta = -600 + 600 * (r % 3) + tri_offset(20);
      phi = -600 + 240 * (r / 3) + tri_offset(20);
      pt -= $urandom_range(3000, 1);
      ahead = $urandom_range(2, 0);
      for (int j = 0; j < ahead; j++) begin
        put_as(ev, region_cand(r, j), pt + 5000 - 1000 * j, eta + tri_offset(30), phi + tri_offset(30),
               (j == 0) ? Muon : Photon);
      end
      put_as(ev, region_cand(r, ahead), pt, eta, phi, $urandom_range(Electron, Charged), 1'($urandom));
      put_as(ev, region_cand(r, ahead + 1), $urandom_range(1200, 100), eta + tri_offset(10),
             phi + tri_offset(10), $urandom_range(Photon, Charged));
    end
    return ev;
  endfunction

  task automatic run_tau_corner();
    lane_event ev;
    lane_record rec;
    bit [TauCfgW-1:0] cfg;
    bit [TauCfgW-1:0] def;
    int previous[NTaus];
    int moved;
    def = brm_tau_model::default_cfg();

    // Worked example of the tau builder description
    ev = new("tau worked example");
    put_as(ev, region_cand(15, 0), 5120, 100, 715, Charged, 1'b0);
    put_as(ev, region_cand(0, 0), 2560, 110, -712, Charged, 1'b1);
    put_as(ev, region_cand(0, 1), 1280, 103, 700, Photon);
    put_as(ev, region_cand(0, 2), 768, 140, 690, Muon);
    send_tau(ev, def);
    expect_corner(ev.label, last_rec.taus[0] == tau_word(140, 100, 715, 3, 2, 0, 12, 1'b1, 1'b0) &&
                  last_rec.taus[1] == 0 && last_rec.tau_wrap);

    // Tau across the phi wrap: prong, strip photon and isolation on the other side
    ev = new("tau across the phi wrap");
    put_as(ev, region_cand(15, 0), 12000, -300, 716, Charged, 1'b1);
    put_as(ev, region_cand(15, 1), 900, -300, 600, Charged, 1'b0);
    put_as(ev, region_cand(0, 0), 4000, -305, -717, Charged, 1'b1);
    put_as(ev, region_cand(0, 1), 3000, -298, -712, Photon);
    put_as(ev, region_cand(0, 2), 2000, -320, -700, Muon, 1'b0);
    send_tau(ev, def, 1'b1);
    expect_corner(ev.label, last_rec.taus[0] == tau_word(296, -300, 716, 3, 2, -2, 31, 1'b1, 1'b0) &&
                  last_rec.tau_wrap);

    // Signal cone of 400: two prongs on the boundary, two just outside
    ev = new("prongs on the signal cone boundary and just outside");
    put_as(ev, region_cand(7, 0), 20000, 100, 100, Charged);
    put_as(ev, region_cand(7, 1), 5000, 112, 116, Electron);
    put_as(ev, region_cand(7, 2), 4000, 100, 80, Charged, 1'b1);
    put_as(ev, region_cand(7, 3), 3000, 120, 101, Charged);
    put_as(ev, region_cand(7, 4), 2000, 99, 80, Electron, 1'b1);
    send_tau(ev, brm_tau_model::pack_cfg(DefTauSeed, 16'd400, DefTauIso, DefStripEta, DefStripPhi, DefIsoRel));
    expect_corner(ev.label, last_rec.taus[0][`BRM_TAU_WPRONGS] == 3 && last_rec.tau_records[0].iso == 5000);

    // Photons on the four edges and two corners of the strip, and just outside
    ev = new("photons on the strip edges and just outside");
    put_as(ev, region_cand(8, 0), 20000, 0, -300, Charged);
    put_as(ev, region_cand(8, 1), 3000, 5, -300, Photon);
    put_as(ev, region_cand(8, 2), 2900, -5, -300, Photon);
    put_as(ev, region_cand(8, 3), 2800, 0, -278, Photon);
    put_as(ev, region_cand(8, 4), 2700, 0, -322, Photon);
    put_as(ev, region_cand(8, 5), 2600, 5, -278, Photon);
    put_as(ev, region_cand(8, 6), 2500, -5, -322, Photon);
    put_as(ev, region_cand(8, 7), 2400, 6, -300, Photon);
    put_as(ev, region_cand(8, 8), 2300, -6, -300, Photon);
    put_as(ev, region_cand(8, 9), 2200, 0, -277, Photon);
    put_as(ev, region_cand(8, 10), 2100, 0, -323, Photon);
    put_as(ev, region_cand(8, 11), 2000, 5, -277, Photon);
    put_as(ev, region_cand(8, 12), 1900, -6, -278, Photon);
    put_as(ev, region_cand(8, 13), 1800, 2, -310, Neutral);
    send_tau(ev, def);
    expect_corner(ev.label, last_rec.tau_records[0].strips == 6 &&
                  last_rec.taus[0][`BRM_TAU_WMODE] == `BRM_TAU_MODE_ONE_PI0 &&
                  last_rec.tau_records[0].pt == 20000 + 3000 + 2900 + 2800 + 2700 + 2600 + 2500);

    // A two-prong and a four-prong tau
    ev = new("two-prong and four-prong taus");
    put_as(ev, region_cand(0, 0), 20000, -500, -600, Charged);
    put_as(ev, region_cand(0, 1), 8000, -495, -590, Charged, 1'b1);
    put_as(ev, region_cand(0, 2), 1500, -497, -605, Photon);
    put_as(ev, region_cand(10, 0), 16000, 0, 300, Electron, 1'b1);
    put_as(ev, region_cand(10, 1), 7000, 5, 305, Charged, 1'b1);
    put_as(ev, region_cand(10, 2), 6000, -5, 298, Charged, 1'b1);
    put_as(ev, region_cand(10, 3), 5000, 10, 290, Charged, 1'b1);
    send_tau(ev, def, 1'b1);
    expect_corner(ev.label, last_rec.taus[0][`BRM_TAU_WMODE] == `BRM_TAU_MODE_TWO &&
                  last_rec.taus[0][`BRM_TAU_WPRONGS] == 2 &&
                  last_rec.taus[1][`BRM_TAU_WMODE] == `BRM_TAU_MODE_OTHER &&
                  last_rec.taus[1][`BRM_TAU_WPRONGS] == 4 && charge_of(last_rec.taus[1]) == -4);

    // Seeds of equal pT: in the two halves, in one half, and in one signal cone
    ev = new("equal tau seeds in both halves");
    put_as(ev, region_cand(13, 0), 15000, 300, 200, Charged);
    put_as(ev, region_cand(4, 0), 15000, -300, -100, Electron);
    put_as(ev, region_cand(11, 0), 12000, 700, 500, Charged);
    put_as(ev, region_cand(10, 0), 12000, -700, 500, Charged);
    put_as(ev, region_cand(16, 0), 9000, -50, 650, Charged);
    put_as(ev, region_cand(1, 0), 9000, -50, -650, Charged);
    put_as(ev, region_cand(5, 0), 7000, 600, -400, Charged);
    put_as(ev, region_cand(6, 0), 7000, 605, -410, Charged, 1'b1);
    send_tau(ev, def);
    expect_corner(ev.label, last_rec.tau_tie_halves && last_rec.tau_seeds == 7 &&
                  last_rec.tau_seed_cand[0] == region_cand(4, 0) &&
                  last_rec.tau_seed_cand[1] == region_cand(13, 0) &&
                  last_rec.tau_seed_cand[2] == region_cand(10, 0) &&
                  last_rec.tau_seed_cand[3] == region_cand(11, 0) &&
                  last_rec.tau_seed_cand[4] == region_cand(1, 0) &&
                  last_rec.tau_seed_cand[5] == region_cand(16, 0) &&
                  last_rec.tau_seed_cand[6] == region_cand(5, 0));

    // More than 8 seeds
    ev = new("ten tau seeds");
    for (int j = 0; j < 10; j++) begin
      put_as(ev, region_cand(17 - j, 0), 30000 - 1000 * j, -600 + 130 * j, -700 + 140 * j, Charged, j[0]);
    end
    send_tau(ev, def);
    expect_corner(ev.label, last_rec.tau_seeds == NTaus && last_rec.tau_tuser[42]);

    // Seed threshold: TAU_SEED - 1 never seeds, TAU_SEED does
    cfg = brm_tau_model::pack_cfg(20'd3000, DefTauSignal, DefTauIso, DefStripEta, DefStripPhi, DefIsoRel);
    ev = new("charged candidate at TAU_SEED - 1 alone");
    put_as(ev, region_cand(8, 0), 50000, 0, 0, Photon);
    put_as(ev, region_cand(8, 1), 3000 - 1, 2, 2, Charged);
    put_as(ev, region_cand(9, 0), 40000, 400, 400, Muon);
    send_tau(ev, cfg);
    expect_corner(ev.label, last_rec.tau_seeds == 0 && !last_rec.tau_tuser[42]);

    ev = new("charged candidates at TAU_SEED and TAU_SEED - 1");
    put_as(ev, region_cand(8, 0), 3000 - 1, 0, 0, Charged);
    put_as(ev, region_cand(13, 0), 3000, 300, 300, Electron);
    send_tau(ev, cfg, 1'b1);
    expect_corner(ev.label, last_rec.tau_seeds == 1 && !last_rec.tau_tuser[42] &&
                  last_rec.tau_seed_cand[0] == region_cand(13, 0));

    // Overflow decided by a leftover head at TAU_SEED, not at TAU_SEED - 1 or a muon
    for (int leftover = 0; leftover < 2; leftover++) begin
      ev = new(leftover ? "leftover tau head at TAU_SEED" : "leftover tau head at TAU_SEED - 1");
      for (int j = 0; j < 8; j++) put_as(ev, region_cand(2 * j, 0), 9000 - j, -600 + 150 * j, -700 + 170 * j, Charged);
      put_as(ev, region_cand(17, 0), 90000, 650, 0, Muon);
      put_as(ev, region_cand(17, 1), leftover ? 3000 : 2999, 650, 300, Charged);
      send_tau(ev, cfg);
      expect_corner(ev.label, last_rec.tau_tuser[42] == leftover && last_rec.tau_seeds == NTaus);
    end

    // TAU_SEED 0 seeds on every charged candidate and never on a photon
    ev = new("photons only at TAU_SEED 0");
    for (int i = 0; i < 20; i++) put_as(ev, region_cand(i % NRegions, i / NRegions), 500 - i, -600 + 60 * i, 400 - 50 * i, Photon);
    send_tau(ev, brm_tau_model::pack_cfg(20'd0, DefTauSignal, DefTauIso, DefStripEta, DefStripPhi, DefIsoRel));
    expect_corner(ev.label, last_rec.tau_seeds == 0 && !last_rec.tau_tuser[42]);

    ev = new("TAU_SEED 0");
    for (int i = 0; i < 12; i++) put_as(ev, region_cand(i, 0), 12 - i, -600 + 100 * i, 400 - 90 * i, Charged);
    send_tau(ev, brm_tau_model::pack_cfg(20'd0, DefTauSignal, DefTauIso, DefStripEta, DefStripPhi, DefIsoRel));
    expect_corner(ev.label, last_rec.tau_seeds == NTaus && last_rec.tau_tuser[42]);

    // TAU_SIGNAL 0 takes only prongs on the seed itself
    ev = new("TAU_SIGNAL 0");
    put_as(ev, region_cand(3, 0), 9000, 50, 100, Charged);
    put_as(ev, region_cand(3, 1), 800, 50, 100, Electron, 1'b1);
    put_as(ev, region_cand(3, 2), 700, 51, 100, Charged);
    put_as(ev, region_cand(3, 3), 600, 50, 101, Charged);
    put_as(ev, region_cand(4, 0), 500, 50, 100, Charged, 1'b1);
    send_tau(ev, brm_tau_model::pack_cfg(20'd1000, 16'd0, DefTauIso, DefStripEta, DefStripPhi, DefIsoRel));
    expect_corner(ev.label, last_rec.taus[0][`BRM_TAU_WPRONGS] == 3 && charge_of(last_rec.taus[0]) == -1);

    // Isolation at 256 x I == TAU_ISO_REL x P, and one unit above
    for (int above = 0; above < 2; above++) begin
      ev = new(above ? "isolation one above the boundary" : "isolation on the boundary");
      put_as(ev, region_cand(9, 0), 3000, 0, 0, Charged);
      put_as(ev, region_cand(9, 1), 1000, 2, 10, Photon);
      put_as(ev, region_cand(9, 2), 900, 2, -3, Neutral);
      put_as(ev, region_cand(9, 3), 600 + above, 0, 40, Electron);
      put_as(ev, region_cand(9, 4), 400, 30, 0, Muon, 1'b1);
      send_tau(ev, def, above[0]);
      expect_corner(ev.label, last_rec.tau_iso_boundary == !above &&
                    last_rec.taus[0][`BRM_TAU_WISOLATED] == !above);
    end

    for (int rel = 0; rel < 2; rel++) begin
      ev = new(rel ? "TAU_ISO_REL 255" : "TAU_ISO_REL 0");
      put_as(ev, region_cand(2, 0), 8000, -400, -400, Charged);
      put_as(ev, region_cand(5, 0), 7000, 400, -400, Charged);
      put_as(ev, region_cand(5, 1), rel ? 7000 : 1, 400, -370, Muon);
      put_as(ev, region_cand(5, 2), 1, 420, -400, Neutral);
      send_tau(ev, brm_tau_model::pack_cfg(DefTauSeed, DefTauSignal, DefTauIso, DefStripEta, DefStripPhi,
                                           rel ? 8'd255 : 8'd0));
      expect_corner(ev.label, last_rec.taus[0][`BRM_TAU_WISOLATED] && last_rec.taus[1] != 0 &&
                    !last_rec.taus[1][`BRM_TAU_WISOLATED]);
    end

    // Isolation by type and across taus: earlier prongs count, photons and
    // neutral hadrons never do
    ev = new("isolation by type and across taus");
    put_as(ev, region_cand(9, 0), 20000, 0, 0, Charged);
    put_as(ev, region_cand(9, 1), 5000, 0, 10, Neutral);
    put_as(ev, region_cand(9, 2), 4000, 0, 30, Photon);
    put_as(ev, region_cand(9, 3), 3000, 10, 10, Muon);
    put_as(ev, region_cand(9, 4), 2500, 3, 3, Electron, 1'b1);
    put_as(ev, region_cand(10, 0), 10000, 0, 40, Charged, 1'b1);
    send_tau(ev, def);
    expect_corner(ev.label, last_rec.tau_records[0].iso == 13000 && last_rec.tau_records[1].iso == 25500 &&
                  last_rec.tau_records[1].strips == 1);

    // Distances at and past the clip
    ev = new("TAU_ISO 65535 and the clip");
    put_as(ev, region_cand(9, 0), 50000, 0, 0, Charged);
    put_as(ev, region_cand(9, 1), 1800, 255, 0, Muon);
    put_as(ev, region_cand(9, 2), 1700, -256, 0, Muon);
    put_as(ev, region_cand(9, 3), 1600, 0, -255, Muon);
    put_as(ev, region_cand(9, 4), 1500, 0, 256, Muon);
    put_as(ev, region_cand(9, 5), 1400, 180, 180, Muon);
    put_as(ev, region_cand(9, 6), 1300, 181, 181, Muon);
    put_as(ev, region_cand(9, 7), 1200, 182, 181, Muon);
    put_as(ev, region_cand(9, 8), 1100, 0, 719, Muon);
    put_as(ev, region_cand(9, 9), 1000, -768, 0, Muon);
    send_tau(ev, brm_tau_model::pack_cfg(DefTauSeed, DefTauSignal, 16'd65535, DefStripEta, DefStripPhi, DefIsoRel));
    expect_corner(ev.label, last_rec.tau_records[0].iso == 6100);

    ev = new("strip of 255 and the clip");
    put_as(ev, region_cand(9, 0), 50000, 0, 0, Charged);
    put_as(ev, region_cand(9, 1), 1400, 255, 255, Photon);
    put_as(ev, region_cand(9, 2), 1300, -255, -255, Photon);
    put_as(ev, region_cand(9, 3), 1200, 256, 0, Photon);
    put_as(ev, region_cand(9, 4), 1100, 0, -256, Photon);
    put_as(ev, region_cand(9, 5), 1000, 300, 719, Photon);
    send_tau(ev, brm_tau_model::pack_cfg(DefTauSeed, 16'd65535, 16'd65535, 8'd255, 8'd255, DefIsoRel), 1'b1);
    expect_corner(ev.label, last_rec.tau_records[0].strips == 2);

    // Prong count and charge clamps
    ev = new("17 negative prongs and 9 positive prongs");
    for (int i = 0; i < 16; i++) put_as(ev, region_cand(0, i), 9000 - 100 * i, -600 + i, -600 - i, Charged, 1'b1);
    put_as(ev, region_cand(1, 0), 8000, -590, -590, Electron, 1'b1);
    for (int i = 0; i < 9; i++) put_as(ev, region_cand(5, i), 6000 - 100 * i, 300 + i, 0, Charged);
    send_tau(ev, brm_tau_model::pack_cfg(DefTauSeed, 16'd2000, DefTauIso, DefStripEta, DefStripPhi, DefIsoRel));
    expect_corner(ev.label, last_rec.taus[0][`BRM_TAU_WPRONGS] == 15 &&
                  charge_of(last_rec.taus[0]) == -8 &&
                  charge_of(last_rec.taus[1]) == 7 &&
                  last_rec.taus[1][`BRM_TAU_WPRONGS] == 9);

    // Saturated pT and isolation sum
    ev = new("saturated tau pT and isolation");
    for (int i = 0; i < 5; i++) put_as(ev, region_cand(6, i), PtMax, 200 + i, -200 - 2 * i, Charged, i[0]);
    put_as(ev, region_cand(7, 0), PtMax, 240, -200, Muon);
    send_tau(ev, def);
    expect_corner(ev.label, last_rec.tau_saturated && last_rec.tau_iso_saturated &&
                  last_rec.taus[0][`BRM_TAU_WPT] == 16'hffff && last_rec.taus[0][`BRM_TAU_WISO] == 13'h1fff);

    // Three prongs at the largest pT with 2343.75 GeV of muons: isolated on
    // the full sums, and at and above the boundary of the same tau
    ev = new("three prongs of 4095.75 GeV and a muon of 2343.75 GeV");
    put_as(ev, region_cand(12, 0), 1048512, 0, 0, Charged);
    put_as(ev, region_cand(12, 1), 1048512, 5, 5, Charged, 1'b1);
    put_as(ev, region_cand(12, 2), 1048512, -5, 3, Electron);
    put_as(ev, region_cand(12, 3), 600000, 40, 0, Muon);
    send_tau(ev, def);
    expect_corner(ev.label, last_rec.taus[0] == tau_word(49149, 0, 0, 4, 3, 1, 8191, 1'b1, 1'b0));

    for (int above = 0; above < 2; above++) begin
      ev = new(above ? "three prongs at the largest pT, one above the boundary" :
               "three prongs at the largest pT on the boundary");
      put_as(ev, region_cand(12, 0), 1048512, 0, 0, Charged);
      put_as(ev, region_cand(12, 1), 1048512, 5, 5, Charged, 1'b1);
      put_as(ev, region_cand(12, 2), 1048512, -5, 3, Electron);
      put_as(ev, region_cand(12, 3), 786384 + above, 40, 0, Muon);
      send_tau(ev, def, 1'b1);
      expect_corner(ev.label, last_rec.taus[0][`BRM_TAU_WISOLATED] == !above && last_rec.tau_iso_boundary == !above);
    end

    // One candidate in a jet and in a tau
    ev = new("candidates in a jet and in a tau");
    put_as(ev, region_cand(14, 0), 10240, 200, 300, Charged);
    put_as(ev, region_cand(14, 1), 3000, 205, 310, Charged, 1'b1);
    put_as(ev, region_cand(14, 2), 2000, 202, 310, Photon);
    put_as(ev, region_cand(14, 3), 1500, 210, 320, Neutral);
    send_tau(ev, def);
    expect_corner(ev.label, last_rec.jets[0][`BRM_JET_WCOUNT] == 4 && last_rec.taus[0][`BRM_TAU_WPRONGS] == 2 &&
                  last_rec.tau_records[0].strips == 1 && last_rec.taus[0][`BRM_TAU_WMODE] == `BRM_TAU_MODE_TWO);

    // Back-to-back events with eight seeds each, every one at another
    // candidate than the same step of the event before
    tau_cfg0 = def;
    tau_cfg1 = def;
    for (int k = 0; k < NTaus; k++) previous[k] = last_rec.tau_seed_cand[k];
    moved = 0;
    for (int n = 0; n < 25; n++) begin
      bit [63:0] taus[NTaus];
      bit [47:0] tau_tuser;
      bit differs;
      bit [9:0] flags;
      for (int attempt = 0; attempt < 100; attempt++) begin
        ev = seed_grid_event("eight moved tau seeds");
        brm_tau_model::build(ev.cand, 32'h0, 10'h0, n[0] ? tau_cfg1 : tau_cfg0, taus, tau_tuser);
        differs = brm_tau_model::last_seeds == NTaus;
        for (int k = 0; k < NTaus; k++) differs &= brm_tau_model::last_seed_cand[k] != previous[k];
        if (differs) break;
      end
      for (int k = 0; k < NTaus; k++) previous[k] = brm_tau_model::last_seed_cand[k];
      flags = '0;
      flags[EpochBit] = n[0];
      ev.set_user(new_id(), flags);
      launch(ev);
      moved += int'(n > 0 && last_rec.tau_moved);
      idle(Spacing);
    end
    expect_corner("eight moved tau seeds", moved == 24);
    drain();
    tau_cfg0 = def;
    tau_cfg1 = def;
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

    // One-cycle resets in the first, a middle and the last tau beat of an event
    foreach (TauResetBeats[r]) begin
      for (int n = 0; n < 2; n++) send(random_event(1'b0), Spacing);
      launch(random_event(1'b0));
      idle(TauOutFirst + TauResetBeats[r]);
      reset_for(1);
      for (int n = 0; n < 3; n++) send(random_event(1'b0), Spacing);
      drain();
    end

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
    bit [63:0] taus[NTaus];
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

    // Worked example of the tau builder and the three prongs at the largest pT
    for (int c = 0; c < NCand; c++) cand[c] = '0;
    cand[0] = cand_word(5120, 100, 715, Charged, 1'b0);
    cand[16] = cand_word(2560, 110, -712, Charged, 1'b1);
    cand[17] = cand_word(1280, 103, 700, Photon);
    cand[18] = cand_word(768, 140, 690, Muon);
    brm_tau_model::build(cand, 32'h0000_0123, 10'h000, brm_tau_model::default_cfg(), taus, tuser);
    want = tau_word(140, 100, 715, 3, 2, 0, 12, 1'b1, 1'b0);
    if (taus[0] !== want || taus[1] !== '0 || tuser !== 48'h0000_0000_0123) begin
      $display("ERROR model: tau worked example gives tau %h TUSER %h, expected %h and 000000000123",
               taus[0], tuser, want);
      return 1'b0;
    end
    for (int c = 0; c < NCand; c++) cand[c] = '0;
    cand[0] = cand_word(1048512, 0, 0, Charged, 1'b0);
    cand[1] = cand_word(1048512, 5, 5, Charged, 1'b1);
    cand[2] = cand_word(1048512, -5, 3, Charged, 1'b0);
    cand[3] = cand_word(600000, 40, 0, Muon);
    brm_tau_model::build(cand, 32'h0000_0124, 10'h000, brm_tau_model::default_cfg(), taus, tuser);
    want = tau_word(49149, 0, 0, 4, 3, 1, 8191, 1'b1, 1'b0);
    if (taus[0] !== want) begin
      $display("ERROR model: three prongs at the largest pT give tau %h, expected %h", taus[0], want);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void section_line(int s);
    $display("%s: %0d events launched, %0d checked, %0d passed, %0d jet beats, %0d tau beats (%0d taus), %0d errors",
             section_name(s), launched[s], checked[s], passed[s], beat_checks[s], tau_beat_checks[s],
             tau_words[s], errors[s]);
  endfunction

  initial begin
    string test;
    string dump_path;
    string tau_dump_path;
    int seed;
    int n_events;
    int n_random;
    int total_errors;
    int value;
    bit run_all;
    bit corners_ok;
    bit [35:0] accuracy_cfg;
    bit [TauCfgW-1:0] accuracy_tau_cfg;

    test = "all";
    void'($value$plusargs("test=%s", test));
    seed = 7;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("pileup=%d", pileup));
    n_events = 2000;
    void'($value$plusargs("events=%d", n_events));
    n_random = 3000;
    void'($value$plusargs("random_events=%d", n_random));
    stop_on_error = $test$plusargs("stop_on_error");
    void'($urandom(seed));
    gen = new(pileup);
    for (int k = 0; k < NJets; k++) previous_seeds[k] = -1;
    for (int k = 0; k < NTaus; k++) previous_tau_seeds[k] = -1;
    run_all = test == "all";
    if (!(test inside {"all", "accuracy", "random", "spacing", "corner", "reset"}))
      $fatal(1, "unknown +test=%s", test);

    // Configuration of the accuracy part
    accuracy_cfg = {DefCone, DefSeed};
    if ($value$plusargs("jet_seed=%d", value)) accuracy_cfg[19:0] = 20'(value);
    if ($value$plusargs("jet_cone=%d", value)) accuracy_cfg[35:20] = 16'(value);
    accuracy_tau_cfg = brm_tau_model::default_cfg();
    if ($value$plusargs("tau_seed=%d", value)) accuracy_tau_cfg[`BRM_TAU_CFG_SEED] = 20'(value);
    if ($value$plusargs("tau_signal=%d", value)) accuracy_tau_cfg[`BRM_TAU_CFG_SIGNAL] = 16'(value);
    if ($value$plusargs("tau_iso=%d", value)) accuracy_tau_cfg[`BRM_TAU_CFG_ISO] = 16'(value);
    if ($value$plusargs("tau_strip_eta=%d", value)) accuracy_tau_cfg[`BRM_TAU_CFG_STRIP_ETA] = 8'(value);
    if ($value$plusargs("tau_strip_phi=%d", value)) accuracy_tau_cfg[`BRM_TAU_CFG_STRIP_PHI] = 8'(value);
    if ($value$plusargs("tau_iso_rel=%d", value)) accuracy_tau_cfg[`BRM_TAU_CFG_ISO_REL] = 8'(value);

    if (!self_check()) begin
      $display("TEST FAILED model self-check");
      $fatal(1, "model self-check");
    end

    if (test == "accuracy") begin
      dump_path = "jet_dump.txt";
      void'($value$plusargs("jet_dump=%s", dump_path));
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "cannot open %s", dump_path);
      if ($value$plusargs("tau_dump=%s", tau_dump_path)) begin
        tau_dump_fd = $fopen(tau_dump_path, "w");
        if (tau_dump_fd == 0) $fatal(1, "cannot open %s", tau_dump_path);
      end
    end
    watchdog_limit = 60 * (n_events + n_random) + 200_000;

    // Reset from a random state, first event right after it
    reset_for(10);

    if (run_all || test == "random") begin
      section = SecRandom;
      cfg0 = {DefCone, DefSeed};
      cfg1 = {16'd2800, 20'd768};
      tau_cfg0 = brm_tau_model::default_cfg();
      tau_cfg1 = brm_tau_model::pack_cfg(20'd768, 16'd900, 16'd5000, 8'd8, 8'd30, 8'd96);
      run_random(n_random, 1'b1, 1'b1);
    end
    if (run_all || test == "spacing") begin
      section = SecSpacing;
      cfg0 = {DefCone, DefSeed};
      cfg1 = {16'd3600, 20'd1024};
      tau_cfg0 = brm_tau_model::default_cfg();
      tau_cfg1 = brm_tau_model::pack_cfg(20'd2560, 16'd300, 16'd12000, 8'd3, 8'd15, 8'd32);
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
      tau_cfg0 = brm_tau_model::default_cfg();
      tau_cfg1 = brm_tau_model::pack_cfg(20'd768, 16'd900, 16'd5000, 8'd8, 8'd30, 8'd96);
      run_reset();
    end
    if (test == "accuracy") begin
      section = SecAccuracy;
      cfg0 = accuracy_cfg;
      cfg1 = accuracy_cfg;
      tau_cfg0 = accuracy_tau_cfg;
      tau_cfg1 = accuracy_tau_cfg;
      run_random(n_events, 1'b0, 1'b0);
      $fclose(dump_fd);
      if (tau_dump_fd != 0) $fclose(tau_dump_fd);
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
    $display("corners: overflow %0d, saturated %0d, wrap %0d, 288 in one cone %0d, tie %0d, empty %0d, flagged %0d, 14+ seeds %0d, 16 seeds all moved %0d, parity 1 %0d",
             seen_overflow, seen_saturated, seen_wrap, seen_full_cone, seen_tie, seen_empty,
             seen_flagged, seen_many_seeds, seen_moved_seeds, seen_parity1);
    $display("tau corners: overflow %0d, saturated %0d, isolation saturated %0d, wrap %0d, tie %0d (%0d across halves), isolation boundary %0d, isolated %0d, not isolated %0d, 8 seeds %0d (%0d all moved)",
             seen_tau_overflow, seen_tau_saturated, seen_tau_iso_saturated, seen_tau_wrap, seen_tau_tie,
             seen_tau_tie_halves, seen_tau_iso_boundary, seen_tau_isolated, seen_tau_not_isolated,
             seen_tau_full, seen_tau_moved);
    $display("tau decay modes: other %0d, one prong %0d, one prong with pi0 %0d, two prongs %0d, three prongs %0d, three prongs with pi0 %0d",
             seen_tau_mode[0], seen_tau_mode[1], seen_tau_mode[2], seen_tau_mode[3], seen_tau_mode[4],
             seen_tau_mode[5]);

    // Every corner must have been seen when all sections ran
    corners_ok = 1'b1;
    if (run_all) begin
      corners_ok = seen_overflow > 0 && seen_saturated > 0 && seen_wrap > 0 && seen_full_cone > 0 &&
          seen_tie > 0 && seen_empty > 0 && seen_flagged > 0 && seen_many_seeds >= 300 &&
          seen_parity1 > 0;
      corners_ok &= seen_tau_overflow > 0 && seen_tau_saturated > 0 && seen_tau_iso_saturated > 0 &&
          seen_tau_wrap > 0 && seen_tau_tie > 0 && seen_tau_tie_halves > 0 && seen_tau_iso_boundary > 0 &&
          seen_tau_isolated > 0 && seen_tau_not_isolated > 0;
      for (int m = 0; m < 6; m++) corners_ok &= seen_tau_mode[m] > 0;
      if (!corners_ok) $display("ERROR corners missing");

      // Back-to-back events whose seeds all moved
      if (seen_moved_seeds < MovedJetFloor) begin
        $display("ERROR jet seeds: %0d passed events with 16 seeds all moved from the event 60 cycles before, below %0d",
                 seen_moved_seeds, MovedJetFloor);
        corners_ok = 1'b0;
      end
      if (seen_tau_moved < MovedTauFloor) begin
        $display("ERROR tau seeds: %0d passed events with 8 seeds all moved from the event before, below %0d",
                 seen_tau_moved, MovedTauFloor);
        corners_ok = 1'b0;
      end
    end

    if (event_count == 0) $display("ERROR no event checked");
    if (total_errors == 0 && corners_ok && idle_errors == 0 && event_count > 0) begin
      $display("TEST PASSED object_lane: %0d events, %0d jet beats and %0d tau beats checked, %0d with 14 or more seeds, %0d with 16 moved jet seeds, %0d overflow, %0d with 8 moved tau seeds",
               event_count, beat_checks[0] + beat_checks[1] + beat_checks[2] + beat_checks[3] + beat_checks[4],
               tau_beat_checks[0] + tau_beat_checks[1] + tau_beat_checks[2] + tau_beat_checks[3] +
               tau_beat_checks[4], seen_many_seeds, seen_moved_seeds, seen_overflow, seen_tau_moved);
      $finish;
    end else begin
      $display("TEST FAILED object_lane: %0d errors, %0d unexpected beats", total_errors, idle_errors);
      $fatal(1, "object_lane failed");
    end
  end

endmodule
`default_nettype wire
