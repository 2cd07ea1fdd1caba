`default_nettype none
// Tau cone unit testbench
`include "brm_defs.vh"

module tb_tau_cone;

  localparam int NCand = `BRM_JET_N_CAND;
  localparam int Half = `BRM_TAU_HALF;
  localparam int RegionSize = `BRM_JET_REGION_SIZE;
  localparam int NRegions = `BRM_JET_N_REGIONS;
  localparam int NTaus = `BRM_TAU_N;
  localparam int PtW = `BRM_JET_CAND_PT_W;
  localparam int AngleW = `BRM_ETA_W;
  localparam int TypeW = `BRM_TYPE_W;
  localparam int CfgW = `BRM_TAU_CFG_W;
  localparam int FlagsW = `BRM_JET_FLAGS_W;
  localparam int PhiHalf = `BRM_PHI_HALF;
  localparam int PhiPeriod = `BRM_PHI_PERIOD;
  localparam int DistMax = `BRM_JET_DIST_MAX;
  localparam int PtMax = (1 << PtW) - 1;
  localparam int ErrorBit = `BRM_FLAG_ERROR;

  // Cycles from the start cycle (J + 49 in the lane)
  localparam int FirstMask = `BRM_TAU_T_STEP0 - `BRM_TAU_T_START + 2;
  localparam int StepCycles = `BRM_TAU_STEP_CYCLES;
  localparam int DoneDelay = `BRM_TAU_T_LAST_READ + 1 - `BRM_TAU_T_START;

  localparam int RandomEvents = 1000;
  localparam int WatchdogCycles = 400_000;

  localparam int TypeNull = 0;
  localparam int TypeCharged = 1;
  localparam int TypeElectron = 2;
  localparam int TypeMuon = 3;
  localparam int TypeNeutral = 4;
  localparam int TypePhoton = 5;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       s_cone_start = 1'b0;
  logic [      `BRM_ID_W-1:0] s_cone_id = '0;
  logic [         FlagsW-1:0] s_cone_flags = '0;
  logic [           CfgW-1:0] s_cone_cfg = '0;
  logic [      NCand*PtW-1:0] s_cone_pt = '0;
  logic [   NCand*AngleW-1:0] s_cone_eta = '0;
  logic [   NCand*AngleW-1:0] s_cone_phi = '0;
  logic [    NCand*TypeW-1:0] s_cone_type = '0;
  logic [          NCand-1:0] s_cone_free = '0;
  wire                        m_mask_valid;
  wire                        m_mask_half;
  wire  [`BRM_TAU_STEP_W-1:0] m_mask_step;
  wire  [           Half-1:0] m_mask_prong;
  wire  [           Half-1:0] m_mask_strip;
  wire  [           Half-1:0] m_mask_iso;
  wire                        m_step_found;
  wire  [         AngleW-1:0] m_step_eta;
  wire  [         AngleW-1:0] m_step_phi;
  wire                        m_done;
  wire  [      `BRM_ID_W-1:0] m_done_id;
  wire  [         FlagsW-1:0] m_done_flags;
  wire  [                7:0] m_done_iso_rel;
  wire                        m_done_overflow;

  brm_tau_cone u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cone_start   (s_cone_start),
      .s_cone_id      (s_cone_id),
      .s_cone_flags   (s_cone_flags),
      .s_cone_cfg     (s_cone_cfg),
      .s_cone_pt      (s_cone_pt),
      .s_cone_eta     (s_cone_eta),
      .s_cone_phi     (s_cone_phi),
      .s_cone_type    (s_cone_type),
      .s_cone_free    (s_cone_free),
      .m_mask_valid   (m_mask_valid),
      .m_mask_half    (m_mask_half),
      .m_mask_step    (m_mask_step),
      .m_mask_prong   (m_mask_prong),
      .m_mask_strip   (m_mask_strip),
      .m_mask_iso     (m_mask_iso),
      .m_step_found   (m_step_found),
      .m_step_eta     (m_step_eta),
      .m_step_phi     (m_step_phi),
      .m_done         (m_done),
      .m_done_id      (m_done_id),
      .m_done_flags   (m_done_flags),
      .m_done_iso_rel (m_done_iso_rel),
      .m_done_overflow(m_done_overflow)
  );

  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Event and configuration
  typedef struct {
    int pt[NCand];
    int eta[NCand];
    int phi[NCand];
    int kind[NCand];
    bit flagged;
    bit [FlagsW-1:0] flags;
    int seed;
    int signal;
    int iso;
    int strip_eta;
    int strip_phi;
    int iso_rel;
    bit [31:0] id;
    string label;
  } event_t;

  // Reference results of one event
  typedef struct {
    bit found[NTaus];
    int seed_cand[NTaus];
    bit prong[NTaus][NCand];
    bit strip[NTaus][NCand];
    bit iso[NTaus][NCand];
    bit iso_used[NTaus];
    bit wrap_prong[NTaus];
    bit tie[NTaus];
    bit overflow;
  } result_t;

  function automatic int wrap_phi(int phi);
    while (phi < -PhiHalf) phi += PhiPeriod;
    while (phi > PhiHalf - 1) phi -= PhiPeriod;
    return phi;
  endfunction

  function automatic int abs_int(int x);
    return (x < 0) ? -x : x;
  endfunction

  function automatic bit is_charged(int kind);
    return (kind == TypeCharged) || (kind == TypeElectron);
  endfunction

  // Heads of the free charged candidates and the seed among them, ties to
  // the lower region
  function automatic int pick_seed(const ref event_t ev, const ref bit free[NCand], output bit tie);
    int best;
    int best_pt;
    int count;
    best = -1;
    best_pt = 0;
    count = 0;
    tie = 1'b0;
    for (int r = 0; r < NRegions; r++) begin
      for (int i = 0; i < RegionSize; i++) begin
        int c;
        c = r * RegionSize + i;
        if (free[c] && is_charged(ev.kind[c])) begin
          if (ev.pt[c] > best_pt) begin
            best = c;
            best_pt = ev.pt[c];
            count = 1;
          end else if (ev.pt[c] == best_pt) begin
            count++;
          end
          break;
        end
      end
    end
    if (best < 0 || ev.flagged || best_pt < ev.seed) return -1;
    tie = count > 1;
    return best;
  endfunction

  function automatic void reference(const ref event_t ev, ref result_t res);
    bit free[NCand];
    bit used[NCand];
    bit tie;
    for (int c = 0; c < NCand; c++) begin
      free[c] = ev.pt[c] != 0;
      used[c] = 1'b0;
    end
    for (int k = 0; k < NTaus; k++) begin
      int s;
      s = pick_seed(ev, free, tie);
      res.found[k] = s >= 0;
      res.seed_cand[k] = s;
      res.iso_used[k] = 1'b0;
      res.wrap_prong[k] = 1'b0;
      res.tie[k] = tie;
      for (int c = 0; c < NCand; c++) begin
        int deta;
        int dphi;
        int d2;
        bit near;
        res.prong[k][c] = 1'b0;
        res.strip[k][c] = 1'b0;
        res.iso[k][c]   = 1'b0;
        if (s < 0) continue;
        deta = ev.eta[c] - ev.eta[s];
        dphi = wrap_phi(ev.phi[c] - ev.phi[s]);
        near = (abs_int(deta) <= DistMax) && (abs_int(dphi) <= DistMax);
        d2   = deta * deta + dphi * dphi;
        if (!near) continue;
        res.prong[k][c] = free[c] && is_charged(ev.kind[c]) && (d2 <= ev.signal);
        res.strip[k][c] = free[c] && (ev.kind[c] == TypePhoton) &&
            (abs_int(deta) <= ev.strip_eta) && (abs_int(dphi) <= ev.strip_phi);
        res.iso[k][c] = (is_charged(ev.kind[c]) || ev.kind[c] == TypeMuon) && (d2 <= ev.iso) &&
            !res.prong[k][c];
        if (res.iso[k][c] && used[c]) res.iso_used[k] = 1'b1;
        if (res.prong[k][c] && abs_int(ev.phi[c] - ev.phi[s]) > PhiHalf) res.wrap_prong[k] = 1'b1;
      end
      for (int c = 0; c < NCand; c++) begin
        if (res.prong[k][c] || res.strip[k][c]) begin
          free[c] = 1'b0;
          used[c] = 1'b1;
        end
      end
    end
    res.overflow = pick_seed(ev, free, tie) >= 0;
  endfunction

  // Generators
  function automatic void clear_event(ref event_t ev, input string label);
    for (int c = 0; c < NCand; c++) begin
      ev.pt[c]   = 0;
      ev.eta[c]  = 0;
      ev.phi[c]  = 0;
      ev.kind[c] = TypeNull;
    end
    ev.flagged = 1'b0;
    ev.flags = FlagsW'($urandom) & ~FlagsW'(1 << ErrorBit);
    ev.seed = `BRM_TAU_SEED_DEFAULT;
    ev.signal = `BRM_TAU_SIGNAL_DEFAULT;
    ev.iso = `BRM_TAU_ISO_DEFAULT;
    ev.strip_eta = `BRM_TAU_STRIP_ETA_DEFAULT;
    ev.strip_phi = `BRM_TAU_STRIP_PHI_DEFAULT;
    ev.iso_rel = `BRM_TAU_ISO_REL_DEFAULT;
    ev.id = $urandom;
    ev.label = label;
  endfunction

  function automatic void place(ref event_t ev, input int c, input int pt, input int eta,
                                input int phi, input int kind);
    ev.pt[c]   = pt;
    ev.eta[c]  = eta;
    ev.phi[c]  = phi;
    ev.kind[c] = kind;
  endfunction

  function automatic int random_kind();
    int u;
    u = $urandom_range(99, 0);
    if (u < 35) return TypeCharged;
    if (u < 45) return TypeElectron;
    if (u < 55) return TypeMuon;
    if (u < 70) return TypeNeutral;
    return TypePhoton;
  endfunction

  function automatic int random_pt();
    int bits;
    bits = $urandom_range(PtW, 1);
    return $urandom_range((1 << bits) - 1, 1);
  endfunction

  function automatic int pick(int a, int b, int c, int d);
    case ($urandom_range(
        3, 0
    ))
      0: return a;
      1: return b;
      2: return c;
      default: return d;
    endcase
  endfunction

  function automatic void random_event(ref event_t ev, input string label);
    int n_centres;
    int centre_eta [16];
    int centre_phi [16];
    int null_share;
    int spread;
    clear_event(ev, label);
    n_centres = $urandom_range(15, 1);
    for (int i = 0; i < n_centres; i++) begin
      centre_eta[i] = ($urandom_range(9, 0) == 0) ? pick(-1024, 1023, -900, 900) :
          $urandom_range(1400, 0) - 700;
      centre_phi[i] = ($urandom_range(3, 0) == 0) ? $urandom_range(PhiHalf - 1, PhiHalf - 30) *
          (($urandom_range(1, 0) == 0) ? 1 : -1) : $urandom_range(PhiPeriod - 1, 0) - PhiHalf;
    end
    null_share = $urandom_range(90, 5);
    spread = pick(4, 15, 40, 120);
    for (int r = 0; r < NRegions; r++) begin
      int pts[$];
      for (int i = 0; i < RegionSize; i++) pts.push_back(random_pt());
      // Regions arrive in descending pT, now and then not
      if ($urandom_range(9, 0) != 0) pts.rsort();
      for (int i = 0; i < RegionSize; i++) begin
        int c;
        int centre;
        c = r * RegionSize + i;
        if ($urandom_range(99, 0) < null_share) begin
          // A null word, or a zero-weight word that keeps its type
          if ($urandom_range(4, 0) == 0) place(ev, c, 0, $urandom_range(200, 0), 0, random_kind());
          continue;
        end
        centre = $urandom_range(n_centres - 1, 0);
        if ($urandom_range(9, 0) == 0) begin
          place(ev, c, pts[i], $urandom_range(2047, 0) - 1024, $urandom_range(PhiPeriod - 1, 0
                ) - PhiHalf, random_kind());
        end else begin
          int eta;
          eta = centre_eta[centre] + $urandom_range(2 * spread, 0) - spread;
          if (eta < -1024) eta = -1024;
          if (eta > 1023) eta = 1023;
          place(ev, c, pts[i], eta, wrap_phi(
                centre_phi[centre] + $urandom_range(2 * spread, 0) - spread), random_kind());
        end
      end
    end
    // Copy a head's pT into another region now and then, for seed ties
    if ($urandom_range(3, 0) == 0) begin
      int a;
      int b;
      a = $urandom_range(NRegions - 1, 0) * RegionSize;
      b = $urandom_range(NRegions - 1, 0) * RegionSize;
      place(ev, b, ev.pt[a], ev.eta[b], ev.phi[b], TypeCharged);
      ev.kind[a] = TypeCharged;
      if (ev.pt[a] == 0) begin
        ev.pt[a] = 4000;
        ev.pt[b] = 4000;
      end
    end
    ev.flagged = $urandom_range(19, 0) == 0;
    ev.seed = pick(`BRM_TAU_SEED_DEFAULT, 0, $urandom_range(PtMax, 0), $urandom_range(8000, 0));
    ev.signal = pick(
        `BRM_TAU_SIGNAL_DEFAULT,
        $urandom_range(
            65535, 0
        ),
        $urandom_range(
            3000, 0
        ),
        pick(
            0, 65535, 1, 130050 & 65535)
    );
    ev.iso = pick(`BRM_TAU_ISO_DEFAULT, $urandom_range(65535, 0), 65535, $urandom_range(20000, 0));
    ev.strip_eta = pick(`BRM_TAU_STRIP_ETA_DEFAULT, $urandom_range(255, 0), 255, 0);
    ev.strip_phi = pick(`BRM_TAU_STRIP_PHI_DEFAULT, $urandom_range(255, 0), 255, 0);
    ev.iso_rel = $urandom_range(255, 0);
  endfunction

  // Directed corners
  localparam int NCorners = 13;

  function automatic void corner_event(ref event_t ev, input int which);
    case (which)
      0: begin
        // The example of the specification: two prongs across the wrap,
        // one strip photon and one muon in the isolation cone
        clear_event(ev, "example");
        place(ev, 0, 5120, 100, 715, TypeCharged);
        place(ev, 16, 2560, 110, -712, TypeCharged);
        place(ev, 32, 1280, 103, 700, TypePhoton);
        place(ev, 48, 768, 140, 690, TypeMuon);
      end
      1: begin
        // Equal heads in regions 2 and 5
        clear_event(ev, "tie");
        place(ev, 5 * RegionSize, 3000, 500, 0, TypeCharged);
        place(ev, 2 * RegionSize, 3000, -500, 0, TypeElectron);
        place(ev, 9 * RegionSize, 3000, 0, 600, TypeCharged);
      end
      2: begin
        // More seeds than steps
        clear_event(ev, "overflow");
        for (int r = 0; r < NRegions; r++) begin
          place(ev, r * RegionSize, 2000 + 10 * r, -900 + 100 * r, -700 + 80 * r, TypeCharged);
        end
      end
      3: begin
        // The second tau isolates with a prong of the first
        clear_event(ev, "iso used");
        place(ev, 0, 5000, 0, 0, TypeCharged);
        place(ev, 16, 4000, 0, 40, TypeCharged);
        place(ev, 17, 300, 0, 50, TypeMuon);
      end
      4: begin
        // TAU_SEED of 0 and regions without a head
        clear_event(ev, "seed zero");
        ev.seed = 0;
        place(ev, 3 * RegionSize + 4, 1, 0, 0, TypeCharged);
        place(ev, 7 * RegionSize, 9, 600, 300, TypePhoton);
        place(ev, 11 * RegionSize + 15, 2, -600, -300, TypeElectron);
      end
      5: begin
        // A flagged event full of seeds
        corner_event(ev, 2);
        ev.label   = "flagged";
        ev.flagged = 1'b1;
      end
      6: begin
        // The 255 clip on every side, with cones that would reach further
        clear_event(ev, "clip");
        ev.signal = 65535;
        ev.iso = 65535;
        ev.strip_eta = 255;
        ev.strip_phi = 255;
        place(ev, 0, 9000, 0, 700, TypeCharged);
        place(ev, 1, 100, 255, 700, TypeCharged);
        place(ev, 2, 100, -256, 700, TypeCharged);
        place(ev, 3, 100, 0, wrap_phi(700 + 255), TypePhoton);
        place(ev, 4, 100, 0, 700 - 256, TypePhoton);
        place(ev, 5, 100, 0, 700 - 255, TypeMuon);
        place(ev, 6, 100, -255, wrap_phi(700 + 256), TypeMuon);
        place(ev, 7, 100, 181, 700 - 181, TypeCharged);
      end
      7: begin
        // Every candidate in one region, one place
        clear_event(ev, "one region");
        for (int i = 0; i < RegionSize; i++)
        place(ev, 6 * RegionSize + i, 8000 - i, -30, -719, random_kind());
        ev.kind[6*RegionSize] = TypeCharged;
      end
      8: begin
        clear_event(ev, "empty");
      end
      9: begin
        // Signal cone of 0 and strip of 0
        clear_event(ev, "cone zero");
        ev.signal = 0;
        ev.strip_eta = 0;
        ev.strip_phi = 0;
        place(ev, 20, 6000, 10, 10, TypeCharged);
        place(ev, 21, 5000, 10, 10, TypeCharged);
        place(ev, 22, 5000, 10, 11, TypeCharged);
        place(ev, 23, 5000, 10, 10, TypePhoton);
      end
      10: begin
        // Seeds at TAU_SEED and one below
        clear_event(ev, "seed edge");
        ev.seed = 3000;
        place(ev, 40, 3000, 0, 0, TypeCharged);
        place(ev, 80, 2999, 800, 0, TypeCharged);
      end
      11: begin
        // Eta extremes and phi across the whole turn
        clear_event(ev, "extremes");
        ev.iso = 65535;
        place(ev, 100, 7000, -1024, -720, TypeCharged);
        place(ev, 101, 100, 1023, -720, TypeCharged);
        place(ev, 102, 100, -1024, 719, TypeCharged);
        place(ev, 103, 100, -1000, 700, TypePhoton);
        place(ev, 104, 100, -1024, 0, TypeMuon);
      end
      default: begin
        // Strip rectangle edges
        clear_event(ev, "strip");
        ev.strip_eta = 7;
        ev.strip_phi = 30;
        place(ev, 150, 4000, 0, 0, TypeCharged);
        place(ev, 151, 100, 7, 30, TypePhoton);
        place(ev, 152, 100, -7, -30, TypePhoton);
        place(ev, 153, 100, 8, 0, TypePhoton);
        place(ev, 154, 100, 0, -31, TypePhoton);
        place(ev, 155, 100, 0, 0, TypeNeutral);
      end
    endcase
  endfunction

  // Reference checks of the corners, worked out by hand
  function automatic void check_corner(int which, const ref result_t res);
    int prongs;
    int strips;
    int isos;
    int taus;
    prongs = 0;
    strips = 0;
    isos   = 0;
    taus   = 0;
    for (int k = 0; k < NTaus; k++) taus += int'(res.found[k]);
    for (int c = 0; c < NCand; c++) begin
      prongs += int'(res.prong[0][c]);
      strips += int'(res.strip[0][c]);
      isos += int'(res.iso[0][c]);
    end
    case (which)
      0:
      if (!(taus == 1 && prongs == 2 && strips == 1 && isos == 1 && res.wrap_prong[0]))
        $fatal(
            1,
            "reference: example gives %0d taus, %0d prongs, %0d strips, %0d iso",
            taus,
            prongs,
            strips,
            isos
        );
      1:
      if (!(res.tie[0] && res.seed_cand[0] == 2 * RegionSize && res.seed_cand[1] == 5 * RegionSize))
        $fatal(1, "reference: tie picks %0d", res.seed_cand[0]);
      2:
      if (!(taus == NTaus && res.overflow))
        $fatal(1, "reference: overflow case gives %0d taus", taus);
      3:
      if (!(taus == 2 && res.iso_used[1] && res.iso[1][0])) $fatal(1, "reference: iso used case");
      4: if (taus != 2) $fatal(1, "reference: seed zero case gives %0d taus", taus);
      9: if (!(prongs == 2 && strips == 1)) $fatal(1, "reference: cone zero case");
      10: if (taus != 1) $fatal(1, "reference: seed edge case gives %0d taus", taus);
      12: if (strips != 2) $fatal(1, "reference: strip case gives %0d strips", strips);
      default: ;
    endcase
  endfunction

  // Bank drive. Outside the frozen window the bank and the context carry
  // noise, so any read outside it shows up as a mismatch.
  task automatic drive_context_noise();
    for (int w = 0; w < NCand / 32; w++) s_cone_free[w*32+:32] = $urandom;
    s_cone_id = $urandom;
    s_cone_flags = FlagsW'($urandom);
    s_cone_cfg = {$urandom, $urandom, $urandom};
  endtask

  task automatic drive_noise();
    for (int w = 0; w < NCand * PtW / 32; w++) s_cone_pt[w*32+:32] = $urandom;
    for (int w = 0; w < NCand * AngleW / 32; w++) begin
      s_cone_eta[w*32+:32] = $urandom;
      s_cone_phi[w*32+:32] = $urandom;
    end
    for (int w = 0; w < NCand * TypeW / 32; w++) s_cone_type[w*32+:32] = $urandom;
    drive_context_noise();
  endtask

  task automatic drive_bank(const ref event_t ev);
    for (int c = 0; c < NCand; c++) begin
      s_cone_pt[c*PtW+:PtW] = ev.pt[c][PtW-1:0];
      s_cone_eta[c*AngleW+:AngleW] = ev.eta[c][AngleW-1:0];
      s_cone_phi[c*AngleW+:AngleW] = ev.phi[c][AngleW-1:0];
      s_cone_type[c*TypeW+:TypeW] = ev.kind[c][TypeW-1:0];
    end
  endtask

  task automatic drive_context(const ref event_t ev);
    for (int c = 0; c < NCand; c++) s_cone_free[c] = ev.pt[c] != 0;
    s_cone_id = ev.id;
    s_cone_flags = ev.flags;
    s_cone_flags[ErrorBit] = ev.flagged;
    s_cone_cfg = '0;
    s_cone_cfg[`BRM_TAU_CFG_SEED] = ev.seed[19:0];
    s_cone_cfg[`BRM_TAU_CFG_SIGNAL] = ev.signal[15:0];
    s_cone_cfg[`BRM_TAU_CFG_ISO] = ev.iso[15:0];
    s_cone_cfg[`BRM_TAU_CFG_STRIP_ETA] = ev.strip_eta[7:0];
    s_cone_cfg[`BRM_TAU_CFG_STRIP_PHI] = ev.strip_phi[7:0];
    s_cone_cfg[`BRM_TAU_CFG_ISO_REL] = ev.iso_rel[7:0];
  endtask

  // Checks of one event, from the start cycle to m_done. A reset ends the
  // event early.
  int n_events = 0;
  int n_taus = 0;
  int n_masks = 0;
  int n_overflow = 0;
  int n_flagged = 0;
  int n_ties = 0;
  int n_wrap = 0;
  int n_iso_used = 0;
  int n_strips = 0;
  int n_no_seed = 0;
  int n_resets = 0;

  function automatic string mask_text(const ref bit mask[NTaus][NCand], input int k,
                                      input int half);
    string text;
    text = "";
    for (int i = 0; i < Half; i++)
    if (mask[k][half*Half+i]) text = {text, $sformatf(" %0d", half * Half + i)};
    return text;
  endfunction

  function automatic string got_text(logic [Half-1:0] mask, int half);
    string text;
    text = "";
    for (int i = 0; i < Half; i++) if (mask[i]) text = {text, $sformatf(" %0d", half * Half + i)};
    return text;
  endfunction

  task automatic check_cycle(const ref event_t ev, const ref result_t res, input int t);
    bit expect_mask;
    int k;
    int half;
    expect_mask = (t >= FirstMask) && (t < FirstMask + StepCycles * NTaus) &&
                  (((t - FirstMask) % StepCycles) < 2);
    k = (t - FirstMask) / StepCycles;
    half = (t - FirstMask) % StepCycles;
    if (m_mask_valid !== expect_mask)
      $fatal(1, "%s: m_mask_valid %b at cycle %0d", ev.label, m_mask_valid, t);
    if (m_done !== (t == DoneDelay)) $fatal(1, "%s: m_done %b at cycle %0d", ev.label, m_done, t);
    if (expect_mask) begin
      bit [Half-1:0] prong;
      bit [Half-1:0] strip;
      bit [Half-1:0] iso;
      int s;
      for (int i = 0; i < Half; i++) begin
        prong[i] = res.prong[k][half*Half+i];
        strip[i] = res.strip[k][half*Half+i];
        iso[i]   = res.iso[k][half*Half+i];
      end
      s = res.seed_cand[k];
      if (m_mask_half !== 1'(half) || int'(m_mask_step) != k)
        $fatal(
            1,
            "%s: step %0d half %0d named as step %0d half %b",
            ev.label,
            k,
            half,
            m_mask_step,
            m_mask_half
        );
      if (m_step_found !== res.found[k])
        $fatal(1, "%s: step %0d found %b, expected %b", ev.label, k, m_step_found, res.found[k]);
      if (res.found[k] && (m_step_eta !== ev.eta[s][AngleW-1:0] || m_step_phi !== ev.phi[s][AngleW-1:0]))
        $fatal(
            1,
            "%s: step %0d seed at %0d %0d, expected candidate %0d at %0d %0d",
            ev.label,
            k,
            $signed(
                m_step_eta
            ),
            $signed(
                m_step_phi
            ),
            s,
            ev.eta[s],
            ev.phi[s]
        );
      if (!res.found[k] && (m_step_eta !== '0 || m_step_phi !== '0))
        $fatal(
            1,
            "%s: step %0d without a seed shows eta %0d phi %0d",
            ev.label,
            k,
            m_step_eta,
            m_step_phi
        );
      if (m_mask_prong !== prong)
        $fatal(
            1,
            "%s: step %0d prongs%s, expected%s",
            ev.label,
            k,
            got_text(
                m_mask_prong, half
            ),
            mask_text(
                res.prong, k, half
            )
        );
      if (m_mask_strip !== strip)
        $fatal(
            1,
            "%s: step %0d strip%s, expected%s",
            ev.label,
            k,
            got_text(
                m_mask_strip, half
            ),
            mask_text(
                res.strip, k, half
            )
        );
      if (m_mask_iso !== iso)
        $fatal(
            1,
            "%s: step %0d iso%s, expected%s",
            ev.label,
            k,
            got_text(
                m_mask_iso, half
            ),
            mask_text(
                res.iso, k, half
            )
        );
      n_masks++;
    end else if ({m_mask_prong, m_mask_strip, m_mask_iso} !== '0) begin
      $fatal(1, "%s: masks outside the mask cycles at cycle %0d", ev.label, t);
    end
    if (t == DoneDelay) begin
      if (m_done_id !== ev.id || m_done_flags[ErrorBit] !== ev.flagged ||
          m_done_flags[FlagsW-1:1] !== ev.flags[FlagsW-1:1] || m_done_iso_rel !== ev.iso_rel[7:0])
        $fatal(
            1,
            "%s: context id %h flags %b iso_rel %0d",
            ev.label,
            m_done_id,
            m_done_flags,
            m_done_iso_rel
        );
      if (m_done_overflow !== res.overflow)
        $fatal(1, "%s: overflow %b, expected %b", ev.label, m_done_overflow, res.overflow);
    end
  endtask

  // One event: the bank is held from the cycle before the start to the last
  // frozen cycle, and the context and free bits only in the start cycle.
  // reset_at > 0 pulls rst_n low at that cycle and ends the event, and the
  // next event starts in the first cycle after the reset.
  bit release_pending = 1'b0;

  task automatic run_event(ref event_t ev, input int gap, input int reset_at);
    result_t res;
    reference(ev, res);
    @(negedge clk);
    drive_bank(ev);
    @(negedge clk);
    drive_context(ev);
    s_cone_start = 1'b1;
    if (release_pending) rst_n = 1'b1;
    release_pending = 1'b0;
    for (int t = 1; t <= DoneDelay; t++) begin
      @(negedge clk);
      s_cone_start = 1'b0;
      drive_context_noise();
      if (reset_at > 0 && t == reset_at) begin
        n_resets++;
        rst_n = 1'b0;
        repeat ($urandom_range(
            3, 1
        )) begin
          @(negedge clk);
          drive_noise();
        end
        release_pending = 1'b1;
        return;
      end
      check_cycle(ev, res, t);
    end
    n_events++;
    n_flagged += int'(ev.flagged);
    n_overflow += int'(res.overflow);
    for (int k = 0; k < NTaus; k++) begin
      n_taus += int'(res.found[k]);
      n_no_seed += int'(!res.found[k] && !ev.flagged);
      n_ties += int'(res.tie[k]);
      n_wrap += int'(res.wrap_prong[k]);
      n_iso_used += int'(res.iso_used[k]);
      for (int c = 0; c < NCand; c++) n_strips += int'(res.strip[k][c]);
    end
    // Quiet cycles up to the next event, which start at least 60 cycles
    // after this one
    for (int t = DoneDelay + 1; t < gap - 1; t++) begin
      @(negedge clk);
      drive_noise();
      if (m_mask_valid !== 1'b0 || m_done !== 1'b0)
        $fatal(1, "%s: output after the event", ev.label);
    end
  endtask

  initial begin
    event_t ev;
    result_t res;
    int n_random;
    drive_noise();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int which = 0; which < NCorners; which++) begin
      corner_event(ev, which);
      reference(ev, res);
      check_corner(which, res);
      run_event(ev, `BRM_EVENT_PERIOD, 0);
    end

    if (!$value$plusargs("events=%d", n_random)) n_random = RandomEvents;
    for (int i = 0; i < n_random; i++) begin
      int gap;
      int reset_at;
      random_event(ev, $sformatf("random %0d", i));
      gap = ($urandom_range(3, 0) == 0) ? $urandom_range(120, 61) : `BRM_EVENT_PERIOD;
      reset_at = ($urandom_range(49, 0) == 0) ? $urandom_range(DoneDelay, 1) : 0;
      run_event(ev, gap, reset_at);
    end

    if (n_ties == 0 || n_wrap == 0 || n_iso_used == 0 || n_strips == 0 || n_overflow == 0 ||
        n_no_seed == 0 || n_flagged == 0 || n_resets == 0)
      $fatal(
          1,
          "a case was not reached: %0d ties, %0d wrapped prongs, %0d used iso, %0d strips, %0d overflow",
          n_ties,
          n_wrap,
          n_iso_used,
          n_strips,
          n_overflow
      );
    $display(
        "TEST PASSED %0d events, %0d taus, %0d masks checked, %0d overflow, %0d flagged, %0d ties, %0d wrapped prongs, %0d used iso, %0d resets",
        n_events, n_taus, n_masks, n_overflow, n_flagged, n_ties, n_wrap, n_iso_used, n_resets);
    $finish;
  end

endmodule
`default_nettype wire
