`default_nettype none
// Reference model of one event through the regionizer
`include "brm_defs.vh"

package brm_region_model_pkg;

  localparam int NumRegions = `BRM_N_REGIONS;
  localparam int NumTypes = 3;
  localparam int TypeTrack = 0;
  localparam int TypeCluster = 1;
  localparam int TypeMuon = 2;
  localparam int PhiPeriod = `BRM_PHI_PERIOD;
  localparam int PhiHalf = `BRM_PHI_HALF;
  localparam int SectorWidth = `BRM_SECTOR_W;
  localparam int Halo = `BRM_HALO;
  localparam int EtaSplit = `BRM_ETA_SPLIT;

  typedef logic [`BRM_ROBJ_W-1:0] robj_t;

  function automatic int link_type(int link);
    if (link < `BRM_N_TRK_LINKS) return TypeTrack;
    if (link < `BRM_N_TRK_LINKS + `BRM_N_CLU_LINKS) return TypeCluster;
    return TypeMuon;
  endfunction

  function automatic int type_cap(int kind);
    case (kind)
      TypeTrack: return `BRM_CAP_TRK;
      TypeCluster: return `BRM_CAP_CLU;
      default: return `BRM_CAP_MU;
    endcase
  endfunction

  function automatic int modulo(int value, int period);
    int r = value % period;
    return (r < 0) ? r + period : r;
  endfunction

  function automatic int payload_eta(logic [`BRM_PAYLOAD_W-1:0] payload);
    logic signed [`BRM_ETA_W-1:0] eta = payload[`BRM_OBJ_ETA];
    return int'(eta);
  endfunction

  function automatic int payload_phi(logic [`BRM_PAYLOAD_W-1:0] payload);
    logic signed [`BRM_PHI_W-1:0] phi = payload[`BRM_OBJ_PHI];
    return int'(phi);
  endfunction

  // Region geometry: holding mask and core region of one object
  function automatic void geometry(input logic [`BRM_PAYLOAD_W-1:0] payload,
                                   output logic [NumRegions-1:0] mask, output int core);
    int q = modulo(payload_phi(payload) + PhiHalf, PhiPeriod);
    int eta = payload_eta(payload);
    bit sector_hold[`BRM_N_SECTORS];
    bit sector_core[`BRM_N_SECTORS];
    bit band_hold[`BRM_N_BANDS];
    bit band_core[`BRM_N_BANDS];
    int cores = 0;

    for (int k = 0; k < `BRM_N_SECTORS; k++) begin
      sector_hold[k] = modulo(q - SectorWidth * k + Halo, PhiPeriod) < SectorWidth + 2 * Halo;
      sector_core[k] = (q >= SectorWidth * k) && (q < SectorWidth * (k + 1));
    end
    band_hold[0] = eta < -EtaSplit + Halo;
    band_hold[1] = (eta >= -EtaSplit - Halo) && (eta < EtaSplit + Halo);
    band_hold[2] = eta >= EtaSplit - Halo;
    band_core[0] = eta < -EtaSplit;
    band_core[1] = (eta >= -EtaSplit) && (eta < EtaSplit);
    band_core[2] = eta >= EtaSplit;

    mask = '0;
    core = -1;
    for (int k = 0; k < `BRM_N_SECTORS; k++)
      for (int b = 0; b < `BRM_N_BANDS; b++) begin
        mask[3*k+b] = sector_hold[k] && band_hold[b];
        if (sector_core[k] && band_core[b]) begin
          core = 3 * k + b;
          cores++;
        end
      end
    if (cores != 1 || !mask[core] || $countones(mask) > 4)
      $fatal(1, "model: object eta %0d phi %0d has %0d core regions, mask %05h", eta,
             payload_phi(payload), cores, mask);
  endfunction

  // Rank: higher pT first, then lower key
  function automatic bit ranks_above(robj_t a, robj_t b);
    logic [`BRM_PT_W-1:0] pt_a = a[`BRM_OBJ_PT];
    logic [`BRM_PT_W-1:0] pt_b = b[`BRM_OBJ_PT];
    if (pt_a != pt_b) return pt_a > pt_b;
    return a[`BRM_ROBJ_KEY] < b[`BRM_ROBJ_KEY];
  endfunction

  class brm_region_model;
    robj_t held[NumRegions][NumTypes][$];
    robj_t kept[NumRegions][NumTypes][$];
    int drops[NumRegions][NumTypes];
    int late[NumRegions][NumTypes];
    bit [NumTypes-1:0] forced;
    bit [NumTypes-1:0] store_forced[NumRegions];
    bit overrun[NumRegions];
    int arrivals;
    int copies;

    // One object from a receiver. An object sent after the close reaches a
    // force-closed store and counts as a late drop in every region it meets.
    function void add(int link, int pos, logic [`BRM_PAYLOAD_W-1:0] payload,
                      bit after_close = 1'b0);
      logic [NumRegions-1:0] mask;
      int core;
      int kind = link_type(link);
      geometry(payload, mask, core);
      arrivals++;
      for (int r = 0; r < NumRegions; r++)
        if (mask[r]) begin
          robj_t entry = '0;
          entry[`BRM_ROBJ_PAYLOAD] = payload;
          entry[`BRM_ROBJ_POS] = pos[`BRM_POS_W-1:0];
          entry[`BRM_ROBJ_LINK] = link[`BRM_LINK_W-1:0];
          entry[`BRM_ROBJ_CORE] = (r == core);
          if (after_close) late[r][kind]++;
          else held[r][kind].push_back(entry);
          copies++;
        end
    endfunction

    // A close marker of this type follows the close, so no region of the
    // type completes and every one of them is force-closed
    function void force_close(int kind);
      forced[kind] = 1'b1;
    endfunction

    // Only the copies that reached the store before its close stay held, and
    // the rest of the region's copies count as late drops. Returns an error
    // for a copy that the region does not hold.
    function string keep_arrived(int region, int kind, robj_t arrived[$], bit store_was_forced);
      robj_t rest[$] = held[region][kind];
      foreach (arrived[i]) begin
        int found = -1;
        foreach (rest[j]) if (found < 0 && rest[j] === arrived[i]) found = j;
        if (found < 0)
          return $sformatf("region %0d type %0d: copy %h reached the store but is not held",
                           region, kind, arrived[i]);
        rest.delete(found);
      end
      late[region][kind] += rest.size();
      held[region][kind] = arrived;
      store_forced[region][kind] = store_was_forced;
      return "";
    endfunction

    // Truncation to the caps in rank order
    function void finish();
      for (int r = 0; r < NumRegions; r++)
        for (int kind = 0; kind < NumTypes; kind++) begin
          robj_t sorted[$] = held[r][kind];
          int cap = type_cap(kind);
          for (int i = 1; i < sorted.size(); i++) begin
            robj_t entry = sorted[i];
            int j = i - 1;
            while (j >= 0 && ranks_above(entry, sorted[j])) begin
              sorted[j+1] = sorted[j];
              j--;
            end
            sorted[j+1] = entry;
          end
          kept[r][kind].delete();
          for (int i = 0; i < sorted.size() && i < cap; i++) kept[r][kind].push_back(sorted[i]);
          drops[r][kind] = sorted.size() - kept[r][kind].size();
        end
      for (int r = 0; r < NumRegions; r++) overrun[r] = |forced || |store_forced[r];
    endfunction
  endclass

endpackage
`default_nettype wire
