`default_nettype none
// Bit-exact model of the seeded-cone jet finder
package brm_jet_pkg;

  `include "brm_defs.vh"

  localparam int NCand = `BRM_JET_N_CAND;
  localparam int NJets = `BRM_JET_N;
  localparam int NRegions = `BRM_JET_N_REGIONS;
  localparam int RegionSize = `BRM_JET_REGION_SIZE;
  localparam int DistMax = `BRM_JET_DIST_MAX;
  localparam int PhiPeriod = `BRM_PHI_PERIOD;
  localparam int PhiHalf = `BRM_PHI_HALF;
  localparam int RecipBits = `BRM_JET_RECIP_BITS;
  localparam int PtShift = `BRM_JET_PT_SHIFT;
  localparam int JetPtMax = (1 << `BRM_JET_PT_W) - 1;

  class brm_jet_model;

    // What the last call of find saw, for the coverage of a testbench
    static int last_seeds;
    static bit last_tie;
    static bit last_wrap;
    static bit last_saturated;
    static int last_max_count;
    static int last_seed_cand[NJets];

    // Reciprocal table entry. The divisor is odd, so the rounding never ties.
    static function longint recip(int m);
      longint divisor;
      divisor = 1025 + 2 * m;
      return ((64'sd1 << 30) + divisor) / (2 * divisor);
    endfunction

    // One wrap into -720 to 719
    static function int wrap_phi(int value);
      if (value < -PhiHalf) return value + PhiPeriod;
      if (value > PhiHalf - 1) return value - PhiPeriod;
      return value;
    endfunction

    static function int field_eta(bit [63:0] word);
      return int'($signed(word[30:20]));
    endfunction

    static function int field_phi(bit [63:0] word);
      return int'($signed(word[41:31]));
    endfunction

    // Highest head at or above the seed threshold, ties to the lower region,
    // or -1 when there is none
    static function int pick_seed(ref int pt[NCand], ref bit free[NCand],
                                  input int jet_seed, output bit tie);
      int best;
      int best_pt;
      best = -1;
      best_pt = 0;
      tie = 1'b0;
      for (int r = 0; r < NRegions; r++) begin
        for (int i = 0; i < RegionSize; i++) begin
          int c;
          c = r * RegionSize + i;
          if (!free[c]) continue;
          if (pt[c] >= jet_seed) begin
            if (best < 0 || pt[c] > best_pt) begin
              best = c;
              best_pt = pt[c];
              tie = 1'b0;
            end else if (pt[c] == best_pt) begin
              tie = 1'b1;
            end
          end
          break;
        end
      end
      return best;
    endfunction

    // Jet word from the sums of one jet
    static function bit [63:0] jet_word(longint sum_pt, longint sum_eta, longint sum_phi, int count,
                                        int seed_eta, int seed_phi, output bit saturated);
      int lead;
      int m;
      longint r;
      longint offset_eta;
      longint offset_phi;
      longint eta;
      int phi;
      longint pt;
      bit [63:0] word;

      // Leading one and mantissa
      lead = 0;
      for (int b = 0; b < 64; b++) if (sum_pt[b]) lead = b;
      if (lead >= RecipBits) m = int'(sum_pt >> (lead - RecipBits)) - (1 << RecipBits);
      else m = int'(sum_pt << (RecipBits - lead)) - (1 << RecipBits);
      r = recip(m);

      // Axis offsets, rounded to the nearest unit
      offset_eta = (sum_eta * r + (64'sd1 <<< (18 + lead))) >>> (19 + lead);
      offset_phi = (sum_phi * r + (64'sd1 <<< (18 + lead))) >>> (19 + lead);

      // Clamps and wrap
      saturated = 1'b0;
      eta = longint'(seed_eta) + offset_eta;
      if (eta < -1024) begin
        eta = -1024;
        saturated = 1'b1;
      end else if (eta > 1023) begin
        eta = 1023;
        saturated = 1'b1;
      end
      phi = wrap_phi(seed_phi + int'(offset_phi));
      pt = sum_pt >> PtShift;
      if (pt > longint'(JetPtMax)) begin
        pt = longint'(JetPtMax);
        saturated = 1'b1;
      end

      word = '0;
      word[`BRM_JET_WPT] = pt[15:0];
      word[`BRM_JET_WETA] = eta[10:0];
      word[`BRM_JET_WPHI] = phi[10:0];
      word[`BRM_JET_WCOUNT] = count[8:0];
      word[`BRM_JET_WSAT] = saturated;
      return word;
    endfunction

    static function void find(input bit [63:0] cand[NCand], input bit [31:0] id,
                              input bit [9:0] flags, input bit [19:0] jet_seed,
                              input bit [15:0] jet_cone, output bit [63:0] jets[NJets],
                              output bit [47:0] tuser);
      int pt[NCand];
      int eta[NCand];
      int phi[NCand];
      bit free[NCand];
      bit overflow;
      bit tie;

      // Unpack
      for (int c = 0; c < NCand; c++) begin
        pt[c] = int'(cand[c][19:0]);
        eta[c] = field_eta(cand[c]);
        phi[c] = field_phi(cand[c]);
        free[c] = pt[c] != 0;
      end
      for (int k = 0; k < NJets; k++) jets[k] = '0;
      overflow = 1'b0;
      last_seeds = 0;
      last_tie = 1'b0;
      last_wrap = 1'b0;
      last_saturated = 1'b0;
      last_max_count = 0;
      for (int k = 0; k < NJets; k++) last_seed_cand[k] = -1;

      // A flagged event has no seed
      if (!flags[`BRM_FLAG_ERROR]) begin
        for (int k = 0; k < NJets; k++) begin
          int seed;
          longint sum_pt;
          longint sum_eta;
          longint sum_phi;
          int count;
          bit saturated;

          seed = pick_seed(pt, free, int'(jet_seed), tie);
          if (seed < 0) break;
          last_seed_cand[k] = seed;
          last_seeds++;
          last_tie |= tie;

          // Cone and sums
          sum_pt = 0;
          sum_eta = 0;
          sum_phi = 0;
          count = 0;
          for (int c = 0; c < NCand; c++) begin
            int deta;
            int dphi_raw;
            int dphi;
            if (!free[c]) continue;
            deta = eta[c] - eta[seed];
            dphi_raw = phi[c] - phi[seed];
            dphi = wrap_phi(dphi_raw);
            if (deta > DistMax || deta < -DistMax || dphi > DistMax || dphi < -DistMax) continue;
            if (deta * deta + dphi * dphi > int'(jet_cone)) continue;
            free[c] = 1'b0;
            sum_pt += longint'(pt[c]);
            sum_eta += longint'(pt[c]) * deta;
            sum_phi += longint'(pt[c]) * dphi;
            count++;
            if (dphi != dphi_raw) last_wrap = 1'b1;
          end

          jets[k] = jet_word(sum_pt, sum_eta, sum_phi, count, eta[seed], phi[seed], saturated);
          last_saturated |= saturated;
          if (count > last_max_count) last_max_count = count;
        end
        overflow = pick_seed(pt, free, int'(jet_seed), tie) >= 0;
      end

      tuser = {5'b0, overflow, flags, id};
    endfunction

  endclass

endpackage
`default_nettype wire
