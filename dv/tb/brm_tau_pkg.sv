`default_nettype none
// Bit-exact model of the hadronic tau builder
package brm_tau_pkg;

  `include "brm_defs.vh"

  localparam int NCand = `BRM_JET_N_CAND;
  localparam int NTaus = `BRM_TAU_N;
  localparam int NRegions = `BRM_JET_N_REGIONS;
  localparam int RegionSize = `BRM_JET_REGION_SIZE;
  localparam int DistMax = `BRM_JET_DIST_MAX;
  localparam int PhiPeriod = `BRM_PHI_PERIOD;
  localparam int PhiHalf = `BRM_PHI_HALF;
  localparam int PtShift = `BRM_TAU_PT_SHIFT;
  localparam int TauPtMax = (1 << `BRM_TAU_PT_W) - 1;
  localparam int TauIsoMax = (1 << `BRM_TAU_ISO_W) - 1;
  localparam int ProngsMax = (1 << `BRM_TAU_PRONGS_W) - 1;

  // One tau before the word format
  typedef struct {
    bit found;
    int seed;
    int eta;
    int phi;
    longint pt;
    longint iso;
    int prongs;
    int strips;
    int charge;
  } brm_tau_record_t;

  class brm_tau_model;

    // What the last call of build saw, for the coverage of a testbench
    static int last_seeds;
    static bit last_tie;
    static bit last_tie_halves;
    static bit last_wrap;
    static bit last_saturated;
    static bit last_iso_saturated;
    static bit last_iso_boundary;
    static bit last_overflow;
    static bit [5:0] last_modes;
    static int last_seed_cand[NTaus];
    static brm_tau_record_t last_records[NTaus];

    static function bit [`BRM_TAU_CFG_W-1:0] pack_cfg(bit [19:0] seed, bit [15:0] signal,
                                                       bit [15:0] iso, bit [7:0] strip_eta,
                                                       bit [7:0] strip_phi, bit [7:0] iso_rel);
      return {iso_rel, strip_phi, strip_eta, iso, signal, seed};
    endfunction

    static function bit [`BRM_TAU_CFG_W-1:0] default_cfg();
      return pack_cfg(`BRM_TAU_SEED_DEFAULT, `BRM_TAU_SIGNAL_DEFAULT, `BRM_TAU_ISO_DEFAULT,
                      `BRM_TAU_STRIP_ETA_DEFAULT, `BRM_TAU_STRIP_PHI_DEFAULT,
                      `BRM_TAU_ISO_REL_DEFAULT);
    endfunction

    // One wrap into -720 to 719
    static function int wrap_phi(int value);
      if (value < -PhiHalf) return value + PhiPeriod;
      if (value > PhiHalf - 1) return value - PhiPeriod;
      return value;
    endfunction

    static function bit is_charged(int kind);
      return kind == `BRM_TYPE_CHARGED || kind == `BRM_TYPE_ELECTRON;
    endfunction

    // Highest region head, ties to the lower region, or -1 when no region has
    // a head or the highest is below the seed threshold
    static function int pick_seed(ref int pt[NCand], ref int kind[NCand], ref bit free[NCand],
                                  input int tau_seed, output bit tie, output bit tie_halves);
      int best;
      int best_pt;
      best = -1;
      best_pt = 0;
      tie = 1'b0;
      tie_halves = 1'b0;
      for (int r = 0; r < NRegions; r++) begin
        for (int i = 0; i < RegionSize; i++) begin
          int c;
          c = r * RegionSize + i;
          if (!free[c] || !is_charged(kind[c])) continue;
          if (best < 0 || pt[c] > best_pt) begin
            best = c;
            best_pt = pt[c];
            tie = 1'b0;
            tie_halves = 1'b0;
          end else if (pt[c] == best_pt) begin
            tie = 1'b1;
            if ((c >= `BRM_TAU_HALF) != (best >= `BRM_TAU_HALF)) tie_halves = 1'b1;
          end
          break;
        end
      end
      if (best >= 0 && best_pt < tau_seed) return -1;
      return best;
    endfunction

    // Tau word from one record
    static function bit [63:0] tau_word(brm_tau_record_t record, int iso_rel,
                                        output bit saturated, output bit iso_saturated);
      longint pt;
      longint iso;
      int mode;
      int prongs;
      int charge;
      bit isolated;
      bit [63:0] word;

      saturated = 1'b0;
      iso_saturated = 1'b0;
      if (!record.found) return '0;

      pt = record.pt >> PtShift;
      if (pt > longint'(TauPtMax)) begin
        pt = longint'(TauPtMax);
        saturated = 1'b1;
      end
      iso = record.iso >> PtShift;
      if (iso > longint'(TauIsoMax)) begin
        iso = longint'(TauIsoMax);
        iso_saturated = 1'b1;
      end

      // Decay mode from the prong and strip counts
      case (record.prongs)
        1: mode = record.strips == 0 ? `BRM_TAU_MODE_ONE : `BRM_TAU_MODE_ONE_PI0;
        2: mode = `BRM_TAU_MODE_TWO;
        3: mode = record.strips == 0 ? `BRM_TAU_MODE_THREE : `BRM_TAU_MODE_THREE_PI0;
        default: mode = `BRM_TAU_MODE_OTHER;
      endcase

      prongs = record.prongs > ProngsMax ? ProngsMax : record.prongs;
      charge = record.charge;
      if (charge > 7) charge = 7;
      if (charge < -8) charge = -8;

      // Isolation on the full sums, never on the clamped pT
      isolated = 256 * record.iso <= longint'(iso_rel) * record.pt;

      word = '0;
      word[`BRM_TAU_WPT] = pt[15:0];
      word[`BRM_TAU_WETA] = record.eta[10:0];
      word[`BRM_TAU_WPHI] = record.phi[10:0];
      word[`BRM_TAU_WMODE] = mode[2:0];
      word[`BRM_TAU_WPRONGS] = prongs[3:0];
      word[`BRM_TAU_WCHARGE] = charge[3:0];
      word[`BRM_TAU_WISO] = iso[12:0];
      word[`BRM_TAU_WISOLATED] = isolated;
      word[`BRM_TAU_WSAT] = saturated;
      return word;
    endfunction

    static function void build(input bit [63:0] cand[NCand], input bit [31:0] id,
                               input bit [9:0] flags, input bit [`BRM_TAU_CFG_W-1:0] cfg,
                               output bit [63:0] taus[NTaus], output bit [47:0] tuser);
      int pt[NCand];
      int eta[NCand];
      int phi[NCand];
      int kind[NCand];
      bit negative[NCand];
      bit free[NCand];
      int tau_seed;
      int signal;
      int iso_cone;
      int strip_eta;
      int strip_phi;
      int iso_rel;
      bit overflow;
      bit tie;
      bit tie_halves;

      tau_seed = int'(cfg[`BRM_TAU_CFG_SEED]);
      signal = int'(cfg[`BRM_TAU_CFG_SIGNAL]);
      iso_cone = int'(cfg[`BRM_TAU_CFG_ISO]);
      strip_eta = int'(cfg[`BRM_TAU_CFG_STRIP_ETA]);
      strip_phi = int'(cfg[`BRM_TAU_CFG_STRIP_PHI]);
      iso_rel = int'(cfg[`BRM_TAU_CFG_ISO_REL]);

      // Unpack
      for (int c = 0; c < NCand; c++) begin
        pt[c] = int'(cand[c][19:0]);
        eta[c] = int'($signed(cand[c][30:20]));
        phi[c] = int'($signed(cand[c][41:31]));
        kind[c] = int'(cand[c][44:42]);
        negative[c] = cand[c][45];
        free[c] = pt[c] != 0;
      end
      for (int k = 0; k < NTaus; k++) begin
        taus[k] = '0;
        last_seed_cand[k] = -1;
        last_records[k] = '{default: 0};
      end
      overflow = 1'b0;
      last_seeds = 0;
      last_tie = 1'b0;
      last_tie_halves = 1'b0;
      last_wrap = 1'b0;
      last_saturated = 1'b0;
      last_iso_saturated = 1'b0;
      last_iso_boundary = 1'b0;
      last_modes = '0;

      // A flagged event has no seed
      if (!flags[`BRM_FLAG_ERROR]) begin
        for (int k = 0; k < NTaus; k++) begin
          brm_tau_record_t record;
          bit prong[NCand];
          int seed;
          bit saturated;
          bit iso_saturated;

          seed = pick_seed(pt, kind, free, tau_seed, tie, tie_halves);
          if (seed < 0) break;
          last_seed_cand[k] = seed;
          last_seeds++;
          last_tie |= tie;
          last_tie_halves |= tie_halves;

          record = '{default: 0};
          record.found = 1'b1;
          record.seed = seed;
          record.eta = eta[seed];
          record.phi = phi[seed];

          // Prongs and strip photons, against the free bits before the step
          for (int c = 0; c < NCand; c++) begin
            int deta;
            int dphi_raw;
            int dphi;
            int d2;
            prong[c] = 1'b0;
            if (pt[c] == 0) continue;
            deta = eta[c] - eta[seed];
            dphi_raw = phi[c] - phi[seed];
            dphi = wrap_phi(dphi_raw);
            if (deta > DistMax || deta < -DistMax || dphi > DistMax || dphi < -DistMax) continue;
            d2 = deta * deta + dphi * dphi;
            if (free[c] && is_charged(kind[c]) && d2 <= signal) begin
              prong[c] = 1'b1;
              record.pt += longint'(pt[c]);
              record.prongs++;
              record.charge += negative[c] ? -1 : 1;
              if (dphi != dphi_raw) last_wrap = 1'b1;
            end else if (free[c] && kind[c] == `BRM_TYPE_PHOTON &&
                         deta <= strip_eta && deta >= -strip_eta &&
                         dphi <= strip_phi && dphi >= -strip_phi) begin
              free[c] = 1'b0;
              record.pt += longint'(pt[c]);
              record.strips++;
              if (dphi != dphi_raw) last_wrap = 1'b1;
            end
          end

          // Isolation over every charged candidate and muon that is not a prong
          for (int c = 0; c < NCand; c++) begin
            int deta;
            int dphi;
            if (pt[c] == 0 || prong[c]) continue;
            if (!is_charged(kind[c]) && kind[c] != `BRM_TYPE_MUON) continue;
            deta = eta[c] - eta[seed];
            dphi = wrap_phi(phi[c] - phi[seed]);
            if (deta > DistMax || deta < -DistMax || dphi > DistMax || dphi < -DistMax) continue;
            if (deta * deta + dphi * dphi > iso_cone) continue;
            record.iso += longint'(pt[c]);
          end
          for (int c = 0; c < NCand; c++) if (prong[c]) free[c] = 1'b0;

          last_records[k] = record;
          taus[k] = tau_word(record, iso_rel, saturated, iso_saturated);
          last_saturated |= saturated;
          last_iso_saturated |= iso_saturated;
          if (256 * record.iso == longint'(iso_rel) * record.pt) last_iso_boundary = 1'b1;
          last_modes[taus[k][`BRM_TAU_WMODE]] = 1'b1;
        end
        overflow = pick_seed(pt, kind, free, tau_seed, tie, tie_halves) >= 0;
      end

      last_overflow = overflow;
      tuser = {5'b0, overflow, flags, id};
    endfunction

  endclass

endpackage
`default_nettype wire
