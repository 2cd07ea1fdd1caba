`default_nettype none
// Testbench classes and transaction-level reference model for one instance
package brm_tb_pkg;

  `include "brm_defs.vh"

  // Sizes
  localparam int NTrk = `BRM_N_TRK_LINKS;
  localparam int NClu = `BRM_N_CLU_LINKS;
  localparam int NObjLinks = `BRM_N_OBJ_LINKS;
  localparam int VtxLink = `BRM_VTX_LINK;
  localparam int NLinks = `BRM_N_LINKS;
  localparam int NRegions = `BRM_N_REGIONS;
  localparam int NSectors = `BRM_N_SECTORS;
  localparam int NBands = `BRM_N_BANDS;
  localparam int NStreams = `BRM_N_STREAMS;
  localparam int OutBeats = `BRM_OUT_BEATS;
  localparam int RegionBeats = `BRM_N_OUT_CAND;
  localparam int NRes = `BRM_N_RES;

  // Geometry
  localparam int PhiPeriod = `BRM_PHI_PERIOD;
  localparam int PhiHalf = `BRM_PHI_HALF;
  localparam int SectorW = `BRM_SECTOR_W;
  localparam int Halo = `BRM_HALO;
  localparam int EtaSplit = `BRM_ETA_SPLIT;
  localparam int SectorSpan = SectorW + 2 * Halo;
  localparam int LphiOrigin = PhiHalf - SectorW / 2;
  localparam int TrkCandBase = `BRM_CAP_TRK;

  // Timing
  localparam int EventPeriod = `BRM_EVENT_PERIOD;
  localparam int HdrLast = `BRM_HDR_WINDOW - 1;
  localparam int EvtLast = `BRM_EVT_WINDOW - 1;
  localparam int TFlags = `BRM_T_FLAGS;
  // Beats count for their event up to two cycles before the flags are sampled
  localparam int TLastBeat = TFlags - 2;
  localparam int TOutFirst = `BRM_T_OUT_FIRST;
  localparam int TOutLast = `BRM_T_OUT_LAST;
  localparam int InstLatency = `BRM_L_INST;

  // Object kinds, also the type index of the drop counters
  localparam int KindTrk = 0;
  localparam int KindClu = 1;
  localparam int KindMu = 2;

  // Receiver states
  localparam int RxWait = 0;
  localparam int RxBody = 1;
  localparam int RxDiscard = 2;
  localparam int RxClosed = 3;

  typedef struct {
    int t;
    bit [63:0] data;
    bit last;
  } beat_t;

  typedef struct {
    int kind;
    int pt;
    int eta;
    int phi;
    int z0;
    bit charge;
    bit em;
  } gobj_t;

  typedef struct {
    bit [46:0] payload;
    int key;
    int pt;
    bit core;
  } robj_t;

  typedef struct {
    int index;
    int ctype;
    int pt;
    int wpt;
    int eta;
    int phi;
    int charge;
    int z0w;
    bit core;
  } cand_t;

  // Hadronic tau decay made by the generator. Mode and prongs are those the
  // tau word gives for the decay, and eta and phi are those of its leading prong.
  typedef struct {
    int mode;
    int prongs;
    int pt;
    int eta;
    int phi;
  } tau_decay_t;

  // Field helpers
  function automatic int sext(longint unsigned value, int width);
    longint x;
    x = longint'(value & ((64'd1 << width) - 1));
    if (x >= (longint'(1) << (width - 1))) x -= (longint'(1) << width);
    return int'(x);
  endfunction

  function automatic int pmod(int a, int m);
    int r;
    r = a % m;
    if (r < 0) r += m;
    return r;
  endfunction

  function automatic int wrap_phi(int phi);
    return pmod(phi + PhiHalf, PhiPeriod) - PhiHalf;
  endfunction

  function automatic int clamp(int v, int lo, int hi);
    if (v < lo) return lo;
    if (v > hi) return hi;
    return v;
  endfunction

  function automatic int link_kind(int link);
    if (link < NTrk) return KindTrk;
    if (link < NTrk + NClu) return KindClu;
    return KindMu;
  endfunction

  function automatic int link_limit(int link);
    return (link_kind(link) == KindMu) ? `BRM_MAX_MU_OBJ : `BRM_MAX_OBJ;
  endfunction

  function automatic int kind_cap(int kind);
    case (kind)
      KindTrk: return `BRM_CAP_TRK;
      KindClu: return `BRM_CAP_CLU;
      default: return `BRM_CAP_MU;
    endcase
  endfunction

  // CRCs
  function automatic bit [31:0] crc32_word(bit [31:0] crc, bit [63:0] word);
    for (int i = 63; i >= 0; i--) begin
      crc = {crc[30:0], 1'b0} ^ ((crc[31] ^ word[i]) ? `BRM_CRC32_POLY : 32'h0);
    end
    return crc;
  endfunction

  function automatic bit [7:0] crc8_vtx(bit [55:0] bits);
    bit [7:0] crc;
    crc = `BRM_CRC8_INIT;
    for (int i = 55; i >= 0; i--) begin
      crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ bits[i]) ? `BRM_CRC8_POLY : 8'h0);
    end
    return crc;
  endfunction

  // Link words
  function automatic bit [63:0] header_word(bit [31:0] id, bit [2:0] slot);
    bit [63:0] w;
    w = '0;
    w[`BRM_HDR_MARK] = `BRM_HDR_MARKER;
    w[`BRM_HDR_SLOT] = slot;
    w[`BRM_HDR_ID] = id;
    return w;
  endfunction

  function automatic bit [63:0] trailer_word(bit [31:0] crc);
    bit [63:0] w;
    w = '0;
    w[`BRM_TRL_MARK] = `BRM_TRL_MARKER;
    w[`BRM_TRL_CRC] = crc;
    return w;
  endfunction

  function automatic bit [63:0] object_word(gobj_t o);
    bit [63:0] w;
    w = '0;
    w[`BRM_OBJ_PT] = o.pt[`BRM_PT_W-1:0];
    w[`BRM_OBJ_ETA] = o.eta[`BRM_ETA_W-1:0];
    w[`BRM_OBJ_PHI] = o.phi[`BRM_PHI_W-1:0];
    if (o.kind == KindClu) begin
      w[`BRM_OBJ_EM] = o.em;
    end else begin
      w[`BRM_OBJ_Z0] = o.z0[`BRM_Z0_W-1:0];
      w[`BRM_OBJ_CHARGE] = o.charge;
    end
    return w;
  endfunction

  function automatic bit [63:0] vertex_word(int z0, bit valid, bit [31:0] id);
    bit [63:0] w;
    w = '0;
    w[`BRM_VTX_Z0] = z0[`BRM_Z0_W-1:0];
    w[`BRM_VTX_VALID] = valid;
    w[`BRM_VTX_ID] = id[7:0];
    w[`BRM_VTX_CRC] = crc8_vtx(w[`BRM_VTX_CRC_COVER]);
    return w;
  endfunction

  // Region geometry
  function automatic int phi_q(int phi);
    return pmod(phi + PhiHalf, PhiPeriod);
  endfunction

  function automatic bit sector_holds(int q, int sector);
    return pmod(q - SectorW * sector + Halo, PhiPeriod) < SectorSpan;
  endfunction

  function automatic bit band_holds(int eta, int band);
    case (band)
      0: return eta < -(EtaSplit - Halo);
      1: return (eta >= -(EtaSplit + Halo)) && (eta < EtaSplit + Halo);
      default: return eta >= EtaSplit - Halo;
    endcase
  endfunction

  function automatic int core_band(int eta);
    if (eta < -EtaSplit) return 0;
    if (eta < EtaSplit) return 1;
    return 2;
  endfunction

  function automatic int region_lphi(int q, int sector);
    return wrap_phi((q - PhiHalf) - (SectorW * sector - LphiOrigin));
  endfunction

  // Candidate word
  function automatic bit [63:0] cand_word(cand_t c);
    bit [63:0] w;
    w = '0;
    w[`BRM_OUT_WPT] = c.wpt[`BRM_WPT_W-1:0];
    w[`BRM_OUT_ETA] = c.eta[`BRM_ETA_W-1:0];
    w[`BRM_OUT_PHI] = c.phi[`BRM_PHI_W-1:0];
    w[`BRM_OUT_TYPE] = c.ctype[`BRM_TYPE_W-1:0];
    w[`BRM_OUT_CHARGE] = c.charge[0];
    w[`BRM_OUT_Z0W] = c.z0w[`BRM_Z0_W-1:0];
    return w;
  endfunction

  function automatic string flag_text(bit [15:0] flags);
    string s;
    s = $sformatf("%03h", flags[9:0]);
    if (flags[`BRM_FLAG_ERROR]) s = {s, " err"};
    if (flags[`BRM_FLAG_CRC]) s = {s, " crc"};
    if (flags[`BRM_FLAG_FRAMING]) s = {s, " framing"};
    if (flags[`BRM_FLAG_ID]) s = {s, " id"};
    if (flags[`BRM_FLAG_VERTEX]) s = {s, " vertex"};
    if (flags[`BRM_FLAG_OVERRUN]) s = {s, " overrun"};
    if (flags[`BRM_FLAG_SUBST]) s = {s, " subst"};
    if (flags[`BRM_FLAG_TRUNC]) s = {s, " trunc"};
    if (flags[`BRM_FLAG_EPOCH]) s = {s, " epoch1"};
    return s;
  endfunction

  // Vertex association and pile-up weight sizes
  localparam int NDz = `BRM_N_DZ;
  localparam int DzW = `BRM_DZ_W;
  localparam int DzBinStep = `BRM_DZ_BIN_STEP;
  localparam int PuWtN = `BRM_PU_WT_N;
  localparam int PuWtW = `BRM_PU_WT_W;
  localparam int PuOne = int'(`BRM_PU_WT_ONE);
  localparam int AlphaW = `BRM_ALPHA_W;
  localparam int ConeW = `BRM_CONE_W;
  localparam int CfgW = `BRM_CFG_W;
  localparam longint PuSumMax = (longint'(1) << `BRM_PU_SUM_W) - 1;
  localparam int WptMax = (1 << `BRM_WPT_W) - 1;
  localparam int WeightFieldMax = (1 << `BRM_WEIGHT_W) - 1;

  // Weight function of the default tables, median and RMS of alpha per band
  localparam real PuMedian[NBands] = '{5.9, 5.9, 5.9};
  localparam real PuRms[NBands] = '{4.0, 4.5, 4.1};
  localparam real Pi = 3.14159265358979323846;

  // We sum erf(x) = 2/sqrt(pi) exp(-x^2) sum 2^n x^(2n+1) / (2n+1)!! because its
  // terms are all positive and keep full double precision where the tables round.
  function automatic real pu_erf(real x);
    real term;
    real sum;
    if (x < 0.0) return -pu_erf(-x);
    if (x > 6.0) return 1.0;
    term = x;
    sum  = x;
    for (int n = 1; n < 400 && term > sum * 1.0e-18; n++) begin
      term = term * 2.0 * x * x / (2.0 * n + 1.0);
      sum += term;
    end
    return 2.0 / $sqrt(Pi) * $exp(-x * x) * sum;
  endfunction

  // Physical alpha minus alpha in pT and angle units
  function automatic real alpha_offset();
    return $ln((720.0 / Pi) * (720.0 / Pi) / 16.0);
  endfunction

  function automatic int default_alpha0(int band);
    return int'((PuMedian[band] - alpha_offset()) * 16384.0);
  endfunction

  function automatic int default_weight(int band, int t);
    return int'(32768.0 * pu_erf((t / 2.0) / (PuRms[band] * $sqrt(2.0))));
  endfunction

  // Configuration image
  class brm_cfg;
    int link_cone;
    int muon_cone;
    int ep_min;
    int ep_max;
    int res_thr[NRes];
    int dz_cut[NDz];
    int pu_r0;
    int pu_rmin;
    int pu_alpha0[NBands];
    int pu_weight[NBands][PuWtN];

    // Default weight tables, computed once
    static bit tables_ready = 0;
    static int alpha0_table[NBands];
    static int weight_table[NBands][PuWtN];

    function new();
      set_defaults();
    endfunction

    function void set_defaults();
      if (!tables_ready) begin
        for (int b = 0; b < NBands; b++) begin
          alpha0_table[b] = default_alpha0(b);
          for (int t = 0; t < PuWtN; t++) weight_table[b][t] = default_weight(b, t);
        end
        tables_ready = 1;
      end
      link_cone = int'(`BRM_DEF_LINK_CONE);
      muon_cone = int'(`BRM_DEF_MUON_CONE);
      ep_min = int'(`BRM_DEF_EP_MIN);
      ep_max = int'(`BRM_DEF_EP_MAX);
      for (int n = 0; n < NRes; n++) res_thr[n] = 8 + 4 * n;
      dz_cut[0] = int'(`BRM_DEF_DZ0);
      dz_cut[1] = int'(`BRM_DEF_DZ1);
      dz_cut[2] = int'(`BRM_DEF_DZ2);
      dz_cut[3] = int'(`BRM_DEF_DZ3);
      pu_r0 = int'(`BRM_DEF_PU_R0);
      pu_rmin = int'(`BRM_DEF_PU_RMIN);
      pu_alpha0 = alpha0_table;
      pu_weight = weight_table;
    endfunction

    function brm_cfg copy();
      brm_cfg c;
      c = new();
      c.link_cone = link_cone;
      c.muon_cone = muon_cone;
      c.ep_min = ep_min;
      c.ep_max = ep_max;
      c.res_thr = res_thr;
      c.dz_cut = dz_cut;
      c.pu_r0 = pu_r0;
      c.pu_rmin = pu_rmin;
      c.pu_alpha0 = pu_alpha0;
      c.pu_weight = pu_weight;
      return c;
    endfunction

    static function bit is_cfg_addr(bit [11:0] addr);
      if (addr[1:0] != 2'b00) return 0;
      return (addr == 12'h100) || (addr == 12'h104) || (addr == 12'h108) ||
             ((addr >= 12'h110) && (addr < 12'h128)) || ((addr >= 12'h130) && (addr < 12'h13C)) ||
             ((addr >= 12'h140) && (addr < 12'h180)) || ((addr >= 12'h200) && (addr < 12'h380));
    endfunction

    function bit [31:0] read(bit [11:0] addr);
      if (!is_cfg_addr(addr)) return 32'h0;
      if (addr == 12'h100) return 32'(link_cone);
      if (addr == 12'h104) return 32'(muon_cone);
      if (addr == 12'h108) return 32'(ep_min | (ep_max << 8));
      if (addr == 12'h120) return 32'(pu_r0);
      if (addr == 12'h124) return 32'(pu_rmin);
      if (addr < 12'h120) return 32'(dz_cut[(addr-12'h110)>>2]);
      if (addr < 12'h140) return 32'(pu_alpha0[(addr-12'h130)>>2]) & field_mask(addr);
      if (addr < 12'h180) return 32'(res_thr[(addr-12'h140)>>2]);
      return 32'(pu_weight[(addr-12'h200)>>7][addr[6:2]]);
    endfunction

    static function bit [31:0] field_mask(bit [11:0] addr);
      if ((addr == 12'h100) || (addr == 12'h104)) return 32'h000F_FFFF;
      if (addr == 12'h108) return 32'h0000_FFFF;
      if ((addr >= 12'h110) && (addr < 12'h120)) return 32'h0000_03FF;
      if ((addr >= 12'h120) && (addr < 12'h140)) return 32'h000F_FFFF;
      if (addr >= 12'h200) return 32'h0000_FFFF;
      return 32'h0000_3FFF;
    endfunction

    function void write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] value;
      bit [31:0] keep;
      if (!is_cfg_addr(addr)) return;
      keep  = {{8{~strb[3]}}, {8{~strb[2]}}, {8{~strb[1]}}, {8{~strb[0]}}};
      value = (read(addr) & keep) | (data & ~keep);
      value &= field_mask(addr);
      if (addr == 12'h100) link_cone = int'(value);
      else if (addr == 12'h104) muon_cone = int'(value);
      else if (addr == 12'h108) begin
        ep_min = int'(value[7:0]);
        ep_max = int'(value[15:8]);
      end else if (addr == 12'h120) pu_r0 = int'(value);
      else if (addr == 12'h124) pu_rmin = int'(value);
      else if (addr < 12'h120) dz_cut[(addr-12'h110)>>2] = int'(value);
      else if (addr < 12'h140) pu_alpha0[(addr-12'h130)>>2] = sext(value, AlphaW);
      else if (addr < 12'h180) res_thr[(addr-12'h140)>>2] = int'(value);
      else pu_weight[(addr-12'h200)>>7][addr[6:2]] = int'(value);
    endfunction

    // Active bank image as the pipeline stages see it
    function bit [CfgW-1:0] bank();
      bit [CfgW-1:0] b;
      b = '0;
      b[`BRM_CFG_LINK_CONE] = ConeW'(link_cone);
      b[`BRM_CFG_MUON_CONE] = ConeW'(muon_cone);
      b[`BRM_CFG_EP_MIN] = 8'(ep_min);
      b[`BRM_CFG_EP_MAX] = 8'(ep_max);
      for (int n = 0; n < NRes; n++)
      b[`BRM_CFG_RES_LSB+`BRM_PT_W*n+:`BRM_PT_W] = `BRM_PT_W'(res_thr[n]);
      for (int n = 0; n < NDz; n++) b[`BRM_CFG_DZ_LSB+DzW*n+:DzW] = DzW'(dz_cut[n]);
      b[`BRM_CFG_PU_R0]   = ConeW'(pu_r0);
      b[`BRM_CFG_PU_RMIN] = ConeW'(pu_rmin);
      for (int i = 0; i < NBands; i++)
      b[`BRM_CFG_ALPHA0_LSB+AlphaW*i+:AlphaW] = AlphaW'(pu_alpha0[i]);
      for (int i = 0; i < NBands; i++)
      for (int t = 0; t < PuWtN; t++)
      b[`BRM_CFG_WT_LSB+PuWtW*(PuWtN*i+t)+:PuWtW] = PuWtW'(pu_weight[i][t]);
      return b;
    endfunction

    function string text();
      return $sformatf(
          "link_cone=%0d muon_cone=%0d ep=%0d..%0d res_thr[0]=%0d res_thr[15]=%0d dz=%0d/%0d/%0d/%0d pu_d2=%0d..%0d alpha0=%0d/%0d/%0d",
          link_cone,
          muon_cone,
          ep_min,
          ep_max,
          res_thr[0],
          res_thr[NRes-1],
          dz_cut[0],
          dz_cut[1],
          dz_cut[2],
          dz_cut[3],
          pu_rmin,
          pu_r0,
          pu_alpha0[0],
          pu_alpha0[1],
          pu_alpha0[2]
      );
    endfunction
  endclass

  // One event as driven on the links
  class brm_event;
    int seq;
    string kind;
    bit [31:0] id;
    bit [2:0] slot;
    longint t0;
    int start_off;
    bit [31:0] start_id;
    bit [2:0] start_slot;
    beat_t beats[NLinks][$];
    int zpv;
    int unique_pts[$];
    int halo_region;
    longint start_cycle;
    // TUSER bits 32 to 38 that a directed event must show, or -1
    int expected_errors;
    tau_decay_t taus[$];

    function new(int seq, bit [31:0] id, bit [2:0] slot, longint t0, int start_off);
      this.seq = seq;
      this.id = id;
      this.slot = slot;
      this.t0 = t0;
      this.start_off = start_off;
      start_id = id;
      start_slot = slot;
      kind = "clean";
      halo_region = -1;
      expected_errors = -1;
    endfunction

    function void sort_link(int k);
      beat_t tmp;
      for (int i = 1; i < beats[k].size(); i++) begin
        for (int j = i; j > 0 && beats[k][j-1].t > beats[k][j].t; j--) begin
          tmp = beats[k][j];
          beats[k][j] = beats[k][j-1];
          beats[k][j-1] = tmp;
        end
      end
    endfunction

    function bit busy(int k, int t);
      foreach (beats[k][i]) if (beats[k][i].t == t) return 1;
      return 0;
    endfunction

    // One CSV line per event and per object as sent, for the accuracy model
    function void dump(int fd);
      bit [63:0] d;
      int pos;
      int eta;
      int phi;
      int z0;
      d  = (beats[VtxLink].size() != 0) ? beats[VtxLink][0].data : 64'h0;
      z0 = sext(d[`BRM_VTX_Z0], `BRM_Z0_W);
      $fwrite(fd, "event,%0d,%0d,%0d,%0d\n", seq, id, z0, d[`BRM_VTX_VALID]);
      for (int k = 0; k < NObjLinks; k++) begin
        pos = 0;
        foreach (beats[k][i]) begin
          if (i == 0 || beats[k][i].last) continue;
          d   = beats[k][i].data;
          eta = sext(d[`BRM_OBJ_ETA], `BRM_ETA_W);
          phi = sext(d[`BRM_OBJ_PHI], `BRM_PHI_W);
          z0  = (link_kind(k) == KindClu) ? 0 : sext(d[`BRM_OBJ_Z0], `BRM_Z0_W);
          $fwrite(fd, "obj,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d\n", seq, k, pos, link_kind(k),
                  d[`BRM_OBJ_PT], eta, phi, z0, d[`BRM_OBJ_CHARGE], d[`BRM_OBJ_EM]);
          pos++;
        end
      end
    endfunction

    function void print();
      string line;
      $display(
          "  stimulus: event %0d kind %s id %08h slot %0d T0 %0d start T0+%0d (start id %08h slot %0d)",
          seq, kind, id, slot, t0, start_off, start_id, start_slot);
      for (int k = 0; k < NLinks; k++) begin
        line = $sformatf("    link %2d:", k);
        foreach (beats[k][i]) begin
          line = {
            line,
            $sformatf(" %0d:%016h%s", beats[k][i].t, beats[k][i].data, beats[k][i].last ? "L" : "")
          };
          if (i % 5 == 4) begin
            $display("%s", line);
            line = "            ";
          end
        end
        if (line != "            ") $display("%s", line);
      end
    endfunction
  endclass

  // Expected outcome of one event
  class brm_result;
    bit [15:0] flags;
    bit [63:0] words[NStreams][OutBeats];
    bit link_crc[NLinks];
    bit link_framing[NLinks];
    bit link_id[NLinks];
    int drops[NRegions][3];
    int forwarded[NObjLinks];
    int held_by[5];
    int cands_out[NRegions];
    int type_out[8];
    int muon_linked;
    int muon_caps;
    int muon_caps_low_bits;
    int electrons;
    int residuals;
    int residuals_cut;
    int clusters_free;
    bit vertex_clear;
    int tracks_kept_primary;
  endclass

  // Bit-exact reference model
  class brm_model;
    robj_t fwd_obj[$];
    int fwd_link[$];
    robj_t region_list[NRegions][3][$];
    int vertex_z0;
    bit vertex_valid;

    // Reciprocal and log tables, 65 entries each
    static bit tables_ready = 0;
    static int rcp_table[65];
    static int log_table[65];

    static function void make_tables();
      if (tables_ready) return;
      for (int i = 0; i <= 64; i++) begin
        rcp_table[i] = ((1 << 23) / (64 + i) + 1) / 2;
        log_table[i] = int'(65536.0 * $ln(1.0 + i / 64.0));
      end
      tables_ready = 1;
    endfunction

    static function int lead(longint unsigned x);
      for (int i = 63; i > 0; i--) if (x[i]) return i;
      return 0;
    endfunction

    static function bit is_primary(brm_cfg cfg, int z0, int eta, int zpv, bit zpv_valid);
      int bin;
      int dz;
      if (!zpv_valid) return 1;
      bin = ((eta < 0) ? -eta : eta) / DzBinStep;
      if (bin > NDz - 1) bin = NDz - 1;
      dz = z0 - zpv;
      if (dz < 0) dz = -dz;
      return dz <= cfg.dz_cut[bin];
    endfunction

    static function bit in_annulus(brm_cfg cfg, longint d2);
      return d2 > longint'(cfg.pu_rmin) && d2 < longint'(cfg.pu_r0);
    endfunction

    // Normalized reciprocal of d2, close to 2^(16+e) / d2
    static function int reciprocal(longint d2, output int e);
      longint unsigned x;
      int i;
      int g;
      make_tables();
      e = lead(d2);
      x = d2 << (19 - e);
      i = int'(x[18:13]);
      g = int'(x[12:1]);
      return rcp_table[i] - (((rcp_table[i] - rcp_table[i+1]) * g + 2048) >>> 12);
    endfunction

    // pT^2 / d2 of one neighbour in units of 2^-24
    static function longint term(int pt, longint d2);
      longint s;
      longint m;
      longint q;
      int k;
      int e;
      int h;
      if (pt == 0) return 0;
      s = longint'(pt) * longint'(pt);
      k = lead(s);
      m = (k >= 15) ? (s >> (k - 15)) : (s << (15 - k));
      q = m * longint'(reciprocal(d2, e));
      h = k - e - 7;
      return (h >= 0) ? (q << h) : (q >>> -h);
    endfunction

    // ln(S) in units of 2^-14
    static function int alpha(longint sum);
      longint unsigned y;
      int b;
      int i;
      int g;
      longint lnm;
      make_tables();
      b   = lead(sum);
      y   = sum << (47 - b);
      i   = int'(y[46:41]);
      g   = int'(y[40:31]);
      lnm = log_table[i] + (((log_table[i+1] - log_table[i]) * g + 512) >>> 10);
      return int'((longint'(b - 24) * 726817 + 16 * lnm + 32) >>> 6);
    endfunction

    static function int weight(brm_cfg cfg, int band, longint sum);
      int u;
      int t;
      int f;
      if (sum == 0) return cfg.pu_weight[band][0];
      u = alpha(sum) - cfg.pu_alpha0[band];
      if (u < 0) return cfg.pu_weight[band][0];
      if (u >= (PuWtN - 1) * 8192) return cfg.pu_weight[band][PuWtN-1];
      t = u >>> 13;
      f = u & 8191;
      return cfg.pu_weight[band][t] +
          (((cfg.pu_weight[band][t+1] - cfg.pu_weight[band][t]) * f + 4096) >>> 13);
    endfunction

    // Sum over the primary charged neighbours of one neutral
    static function longint neighbour_sum(brm_cfg cfg, int eta, int lphi, const ref int nb_eta[$],
                                          const ref int nb_lphi[$], const ref int nb_pt[$]);
      longint sum;
      longint d2;
      sum = 0;
      foreach (nb_eta[j]) begin
        d2 = longint'(eta - nb_eta[j]) * longint'(eta - nb_eta[j]) +
             longint'(lphi - nb_lphi[j]) * longint'(lphi - nb_lphi[j]);
        if (in_annulus(cfg, d2)) sum += term(nb_pt[j], d2);
      end
      return (sum > PuSumMax) ? PuSumMax : sum;
    endfunction

    static function int weighted_pt(int pt, int w);
      longint v;
      v = (longint'(pt) * longint'(w) + 256) >>> 9;
      return (v > WptMax) ? WptMax : int'(v);
    endfunction

    static function int weight_field(int w);
      int v;
      v = (w + 32) >>> 6;
      return (v > WeightFieldMax) ? WeightFieldMax : v;
    endfunction

    local function bit ranks_above(robj_t a, robj_t b);
      return (a.pt > b.pt) || ((a.pt == b.pt) && (a.key < b.key));
    endfunction

    // Object link receiver, one packet
    local function void rx_object(brm_event ev, int k, brm_result res);
      int state;
      int count;
      bit [31:0] crc;
      bit [63:0] d;
      int t;
      robj_t o;
      state = RxWait;
      count = 0;
      crc   = `BRM_CRC32_INIT;
      foreach (ev.beats[k][i]) begin
        t = ev.beats[k][i].t;
        d = ev.beats[k][i].data;
        if (t < ev.start_off || t > TLastBeat) continue;
        if (t > EvtLast) begin
          res.link_framing[k] = 1;
          continue;
        end
        case (state)
          RxWait: begin
            if (d[`BRM_HDR_MARK] == `BRM_HDR_MARKER) begin
              if (t > HdrLast) begin
                res.link_framing[k] = 1;
                state = RxDiscard;
              end else if (ev.beats[k][i].last) begin
                res.link_framing[k] = 1;
                state = RxClosed;
              end else begin
                if (d[`BRM_HDR_ID] != ev.start_id || d[`BRM_HDR_SLOT] != ev.start_slot)
                  res.link_id[k] = 1;
                crc   = crc32_word(`BRM_CRC32_INIT, d);
                state = RxBody;
              end
            end else begin
              res.link_framing[k] = 1;
            end
          end
          RxBody: begin
            if (ev.beats[k][i].last) begin
              if (d[`BRM_TRL_MARK] != `BRM_TRL_MARKER) res.link_framing[k] = 1;
              if (d[`BRM_TRL_CRC] != crc) res.link_crc[k] = 1;
              state = RxClosed;
            end else if (count < link_limit(k)) begin
              o.payload = d[`BRM_OBJ_PAYLOAD];
              o.key = 32 * k + count;
              o.pt = int'(d[`BRM_OBJ_PT]);
              o.core = 0;
              fwd_obj.push_back(o);
              fwd_link.push_back(k);
              crc = crc32_word(crc, d);
              count++;
            end else begin
              res.link_framing[k] = 1;
              state = RxDiscard;
            end
          end
          RxDiscard: begin
            if (ev.beats[k][i].last) state = RxClosed;
          end
          default: res.link_framing[k] = 1;
        endcase
      end
      if (state != RxClosed) res.link_framing[k] = 1;
      res.forwarded[k] = count;
    endfunction

    // Vertex receiver
    local function void rx_vertex(brm_event ev, brm_result res);
      int n;
      bit [63:0] d;
      n = 0;
      vertex_z0 = 0;
      vertex_valid = 0;
      foreach (ev.beats[VtxLink][i]) begin
        if (ev.beats[VtxLink][i].t < ev.start_off || ev.beats[VtxLink][i].t > TLastBeat) continue;
        if (ev.beats[VtxLink][i].t > EvtLast) begin
          res.link_framing[VtxLink] = 1;
          continue;
        end
        n++;
        d = ev.beats[VtxLink][i].data;
        if (n > 1) begin
          res.link_framing[VtxLink] = 1;
        end else begin
          vertex_z0 = sext(d[`BRM_VTX_Z0], `BRM_Z0_W);
          vertex_valid = d[`BRM_VTX_VALID];
          if (!ev.beats[VtxLink][i].last) res.link_framing[VtxLink] = 1;
          if (crc8_vtx(d[`BRM_VTX_CRC_COVER]) != d[`BRM_VTX_CRC]) res.link_crc[VtxLink] = 1;
          if (d[`BRM_VTX_ID] != ev.start_id[7:0]) res.link_id[VtxLink] = 1;
        end
      end
      if (n == 0) res.link_framing[VtxLink] = 1;
    endfunction

    // Regionizer: region lists per type, in rank order, up to the caps
    local function void regionize(brm_result res);
      int q;
      int eta;
      int kind;
      int core_r;
      int n_held;
      int pos;
      int last_kept;
      int first_dropped;
      robj_t o;
      for (int r = 0; r < NRegions; r++) for (int t = 0; t < 3; t++) region_list[r][t].delete();
      foreach (fwd_obj[i]) begin
        q = phi_q(sext(fwd_obj[i].payload[`BRM_OBJ_PHI], `BRM_PHI_W));
        eta = sext(fwd_obj[i].payload[`BRM_OBJ_ETA], `BRM_ETA_W);
        kind = link_kind(fwd_link[i]);
        core_r = 3 * (q / SectorW) + core_band(eta);
        n_held = 0;
        for (int s = 0; s < NSectors; s++) begin
          if (!sector_holds(q, s)) continue;
          for (int b = 0; b < NBands; b++) begin
            if (!band_holds(eta, b)) continue;
            o = fwd_obj[i];
            o.core = (3 * s + b == core_r);
            pos = region_list[3*s+b][kind].size();
            while (pos > 0 && ranks_above(o, region_list[3*s+b][kind][pos-1])) pos--;
            region_list[3*s+b][kind].insert(pos, o);
            n_held++;
          end
        end
        if (n_held >= 1 && n_held <= 4) res.held_by[n_held]++;
        else res.held_by[0]++;
      end
      for (int r = 0; r < NRegions; r++) begin
        if (region_list[r][KindMu].size() > `BRM_CAP_MU) begin
          last_kept = region_list[r][KindMu][`BRM_CAP_MU-1].pt;
          first_dropped = region_list[r][KindMu][`BRM_CAP_MU].pt;
          res.muon_caps++;
          if (last_kept >> 2 == first_dropped >> 2) res.muon_caps_low_bits++;
        end
        for (int t = 0; t < 3; t++) begin
          res.drops[r][t] = 0;
          while (region_list[r][t].size() > kind_cap(
              t
          )) begin
            void'(region_list[r][t].pop_back());
            res.drops[r][t]++;
          end
        end
      end
    endfunction

    // Linker, builder, weights and sorter for one region
    local function void build_region(int r, brm_cfg cfg, brm_result res);
      int sector;
      int band;
      int n_trk;
      int n_clu;
      int n_mu;
      int trk_eta[$];
      int trk_lphi[$];
      int clu_eta[$];
      int clu_lphi[$];
      int muon_linked[$];
      bit primary[$];
      int nb_eta[$];
      int nb_lphi[$];
      int nb_pt[$];
      int w;
      int cluster_of[$];
      int sum[$];
      int n_linked[$];
      int best;
      longint best_d2;
      longint d2;
      int clu_pt;
      cand_t cands[$];
      cand_t c;
      int pos;
      int z0;
      bit [46:0] p;
      sector = r / 3;
      band = r % 3;
      n_trk = region_list[r][KindTrk].size();
      n_clu = region_list[r][KindClu].size();
      n_mu = region_list[r][KindMu].size();

      for (int t = 0; t < n_trk; t++) begin
        p = region_list[r][KindTrk][t].payload;
        trk_eta.push_back(sext(p[`BRM_OBJ_ETA], `BRM_ETA_W));
        trk_lphi.push_back(region_lphi(phi_q(sext(p[`BRM_OBJ_PHI], `BRM_PHI_W)), sector));
        z0 = sext(p[`BRM_OBJ_Z0], `BRM_Z0_W);
        primary.push_back(is_primary(cfg, z0, trk_eta[t], vertex_z0, vertex_valid));
        if (!vertex_valid && !is_primary(cfg, z0, trk_eta[t], vertex_z0, 1))
          res.tracks_kept_primary++;
        muon_linked.push_back(0);
        cluster_of.push_back(-1);
      end
      for (int k = 0; k < n_clu; k++) begin
        p = region_list[r][KindClu][k].payload;
        clu_eta.push_back(sext(p[`BRM_OBJ_ETA], `BRM_ETA_W));
        clu_lphi.push_back(region_lphi(phi_q(sext(p[`BRM_OBJ_PHI], `BRM_PHI_W)), sector));
        sum.push_back(0);
        n_linked.push_back(0);
      end

      // Muon to track
      for (int m = 0; m < n_mu; m++) begin
        int mu_eta;
        int mu_lphi;
        p = region_list[r][KindMu][m].payload;
        mu_eta = sext(p[`BRM_OBJ_ETA], `BRM_ETA_W);
        mu_lphi = region_lphi(phi_q(sext(p[`BRM_OBJ_PHI], `BRM_PHI_W)), sector);
        best = -1;
        best_d2 = 0;
        for (int t = 0; t < n_trk; t++) begin
          d2 = longint'(mu_eta - trk_eta[t]) * longint'(mu_eta - trk_eta[t]) +
               longint'(mu_lphi - trk_lphi[t]) * longint'(mu_lphi - trk_lphi[t]);
          if (d2 <= longint'(cfg.muon_cone) && (best < 0 || d2 < best_d2)) begin
            best  = t;
            best_d2 = d2;
          end
        end
        if (best >= 0) muon_linked[best] = 1;
      end

      // Track to cluster
      for (int t = 0; t < n_trk; t++) begin
        if (muon_linked[t]) continue;
        best  = -1;
        best_d2 = 0;
        for (int k = 0; k < n_clu; k++) begin
          d2 = longint'(trk_eta[t] - clu_eta[k]) * longint'(trk_eta[t] - clu_eta[k]) +
               longint'(trk_lphi[t] - clu_lphi[k]) * longint'(trk_lphi[t] - clu_lphi[k]);
          if (d2 <= longint'(cfg.link_cone) && (best < 0 || d2 < best_d2)) begin
            best  = k;
            best_d2 = d2;
          end
        end
        cluster_of[t] = best;
        if (best >= 0) begin
          sum[best] += region_list[r][KindTrk][t].pt;
          n_linked[best]++;
        end
      end

      // Track candidates
      for (int t = 0; t < n_trk; t++) begin
        p = region_list[r][KindTrk][t].payload;
        c.index = t;
        c.pt = region_list[r][KindTrk][t].pt;
        c.eta = trk_eta[t];
        c.phi = phi_q(sext(p[`BRM_OBJ_PHI], `BRM_PHI_W)) - PhiHalf;
        c.charge = int'(p[`BRM_OBJ_CHARGE]);
        c.z0w = int'(p[`BRM_OBJ_Z0]);
        c.core = region_list[r][KindTrk][t].core;
        if (muon_linked[t]) begin
          c.ctype = int'(`BRM_TYPE_MUON);
          res.muon_linked++;
        end else if (cluster_of[t] >= 0 &&
                     region_list[r][KindClu][cluster_of[t]].payload[`BRM_OBJ_EM] &&
                     cfg.ep_min * c.pt <= 16 * region_list[r][KindClu][cluster_of[t]].pt &&
                     16 * region_list[r][KindClu][cluster_of[t]].pt <= cfg.ep_max * c.pt) begin
          c.ctype = int'(`BRM_TYPE_ELECTRON);
          res.electrons++;
        end else begin
          c.ctype = int'(`BRM_TYPE_CHARGED);
        end
        cands.push_back(c);
      end

      // Cluster candidates
      for (int k = 0; k < n_clu; k++) begin
        p = region_list[r][KindClu][k].payload;
        c.index = TrkCandBase + k;
        c.eta = clu_eta[k];
        c.phi = phi_q(sext(p[`BRM_OBJ_PHI], `BRM_PHI_W)) - PhiHalf;
        c.charge = 0;
        c.core = region_list[r][KindClu][k].core;
        c.ctype = p[`BRM_OBJ_EM] ? int'(`BRM_TYPE_PHOTON) : int'(`BRM_TYPE_NEUTRAL);
        clu_pt = region_list[r][KindClu][k].pt;
        if (n_linked[k] == 0) begin
          c.pt = clu_pt;
          res.clusters_free++;
        end else begin
          int n;
          n = sum[k] >> 4;
          if (n > NRes - 1) n = NRes - 1;
          if (clu_pt - sum[k] > cfg.res_thr[n]) begin
            c.pt = clu_pt - sum[k];
            res.residuals++;
          end else begin
            res.residuals_cut++;
            continue;
          end
        end
        cands.push_back(c);
      end

      // Pile-up weights
      foreach (cands[i]) begin
        if (cands[i].index < TrkCandBase && primary[cands[i].index]) begin
          nb_eta.push_back(cands[i].eta);
          nb_lphi.push_back(trk_lphi[cands[i].index]);
          nb_pt.push_back(cands[i].pt);
        end
      end
      foreach (cands[i]) begin
        if (cands[i].index < TrkCandBase) begin
          w = primary[cands[i].index] ? PuOne : 0;
        end else begin
          w = weight(
              cfg,
              band,
              neighbour_sum(
                  cfg, cands[i].eta, clu_lphi[cands[i].index-TrkCandBase], nb_eta, nb_lphi, nb_pt)
          );
          cands[i].z0w = weight_field(w);
        end
        cands[i].wpt = weighted_pt(cands[i].pt, w);
      end

      // Sort eligible candidates, ties to the lower index
      begin
        cand_t ranked[$];
        foreach (cands[i]) begin
          if (!cands[i].core || cands[i].wpt == 0) continue;
          pos = ranked.size();
          while (pos > 0 && (cands[i].wpt > ranked[pos-1].wpt ||
                             (cands[i].wpt == ranked[pos-1].wpt &&
                              cands[i].index < ranked[pos-1].index)))
          pos--;
          ranked.insert(pos, cands[i]);
        end
        for (int b = 0; b < RegionBeats; b++) begin
          if (b < ranked.size()) begin
            res.words[sector][RegionBeats*band+b] = cand_word(ranked[b]);
            res.type_out[ranked[b].ctype]++;
          end else begin
            res.words[sector][RegionBeats*band+b] = '0;
          end
        end
        res.cands_out[r] = (ranked.size() > RegionBeats) ? RegionBeats : ranked.size();
      end
    endfunction

    function brm_result predict(brm_event ev, brm_cfg cfg, bit parity);
      brm_result res;
      bit any_trunc;
      res = new();
      fwd_obj.delete();
      fwd_link.delete();
      for (int k = 0; k < NObjLinks; k++) rx_object(ev, k, res);
      rx_vertex(ev, res);
      res.vertex_clear = !vertex_valid && !res.link_crc[VtxLink] && !res.link_framing[VtxLink] &&
          !res.link_id[VtxLink];
      regionize(res);

      res.flags = '0;
      for (int k = 0; k < NObjLinks; k++) begin
        if (res.link_crc[k]) res.flags[`BRM_FLAG_CRC] = 1;
        if (res.link_framing[k]) res.flags[`BRM_FLAG_FRAMING] = 1;
        if (res.link_id[k]) res.flags[`BRM_FLAG_ID] = 1;
      end
      if (res.link_crc[VtxLink] || res.link_framing[VtxLink] || res.link_id[VtxLink])
        res.flags[`BRM_FLAG_VERTEX] = 1;
      any_trunc = 0;
      for (int r = 0; r < NRegions; r++)
      for (int t = 0; t < 3; t++) if (res.drops[r][t] != 0) any_trunc = 1;
      res.flags[`BRM_FLAG_TRUNC] = any_trunc;
      res.flags[`BRM_FLAG_EPOCH] = parity;
      res.flags[`BRM_FLAG_ERROR] = |res.flags[`BRM_FLAG_SUBST:`BRM_FLAG_CRC];

      for (int r = 0; r < NRegions; r++) build_region(r, cfg, res);
      if (res.flags[`BRM_FLAG_ERROR]) begin
        for (int s = 0; s < NStreams; s++) for (int b = 0; b < OutBeats; b++) res.words[s][b] = '0;
        for (int i = 0; i < 8; i++) res.type_out[i] = 0;
        for (int r = 0; r < NRegions; r++) res.cands_out[r] = 0;
      end
      return res;
    endfunction
  endclass

  // Share of random events without a primary vertex, one in NoVertexOdds
  localparam int NoVertexOdds = 16;

  // Event generator: jets, pile-up and link packing
  class brm_generator;
    int pileup;
    bit full;
    int hdr_off[NObjLinks];
    int min_off;
    bit [2:0] slot;
    bit [31:0] next_id;
    int seq;
    int zpv;
    bit zpv_valid;
    gobj_t objs[3][$];
    int late_last;

    // Share of physics events in percent that carry hadronic taus among their
    // jets, and the taus of the last event
    int tau_percent;
    tau_decay_t taus[$];

    function new(int pileup, bit full, int skew);
      this.pileup = pileup;
      this.full = full;
      late_last = TLastBeat;
      min_off = HdrLast;
      for (int k = 0; k < NObjLinks; k++) begin
        hdr_off[k] = $urandom_range(HdrLast, skew);
        if (hdr_off[k] < min_off) min_off = hdr_off[k];
      end
      slot = 3'($urandom_range(`BRM_N_SLOTS - 1, 0));
      next_id = $urandom & 32'h00FF_FFF0 | 32'(slot);
      seq = 0;
    endfunction

    // Chip lanes: the earliest header is the grid point, and ids follow the slot
    function void set_slot(bit [2:0] new_slot, bit [31:0] first_id);
      slot = new_slot;
      next_id = first_id;
      if (min_off != 0) begin
        hdr_off[$urandom_range(NObjLinks-1, 0)] = 0;
        min_off = 0;
      end
    endfunction

    function int tri_offset(int width);
      return $urandom_range(width, 0) - $urandom_range(width, 0);
    endfunction

    function int rand_pt(int lo, int hi);
      return $urandom_range(hi, lo);
    endfunction

    function void add(int kind, int pt, int eta, int phi, int z0, bit charge, bit em);
      gobj_t o;
      o.kind = kind;
      o.pt = clamp(pt, 1, (1 << `BRM_PT_W) - 1);
      o.eta = clamp(eta, -1023, 1023);
      o.phi = wrap_phi(phi);
      o.z0 = clamp(z0, -(1 << (`BRM_Z0_W - 1)), (1 << (`BRM_Z0_W - 1)) - 1);
      o.charge = charge;
      o.em = (kind == KindClu) ? em : 1'b0;
      objs[kind].push_back(o);
    endfunction

    // Object whose phi field is sent as given, also outside -720 to 719
    function void add_raw(int kind, int pt, int eta, int phi, bit em);
      add(kind, pt, eta, 0, 0, 0, em);
      objs[kind][objs[kind].size()-1].phi = phi;
    endfunction

    // Particles around a jet axis and from pile-up vertices
    function void physics_event();
      for (int t = 0; t < 3; t++) objs[t].delete();
      zpv = $urandom_range(400, 0) - 200;
      add_jets();
      for (int v = 0; v < pileup; v++) begin
        int z;
        z = $urandom_range(800, 0) - 400;
        repeat ($urandom_range(
            3, 0
        )) begin
          add(KindTrk, rand_pt(4, 60), $urandom_range(2046, 0) - 1023, $urandom_range(
              PhiPeriod - 1, 0) - PhiHalf, z + tri_offset(4), 1'($urandom), 0);
        end
        if ($urandom_range(2, 0) == 0) begin
          add(KindClu, rand_pt(2, 40), $urandom_range(2046, 0) - 1023, $urandom_range(
              PhiPeriod - 1, 0) - PhiHalf, 0, 0, 1'($urandom));
        end
      end
    endfunction

    // Jets from the primary vertex, one or two of them hadronic tau decays in
    // tau_percent of the events. With tau_percent at 0 the draws are those of
    // the instance tests.
    function void add_jets();
      int n_jets;
      int n_taus;
      int axis_eta[$];
      int axis_phi[$];
      n_jets = $urandom_range(4, 1);
      n_taus = 0;
      taus.delete();
      if (tau_percent > 0 && $urandom_range(99, 0) < tau_percent)
        n_taus = (n_jets > 1 && $urandom_range(3, 0) == 0) ? 2 : 1;
      for (int j = 0; j < n_jets - n_taus; j++) begin
        int eta0;
        int phi0;
        int n_particles;
        eta0 = $urandom_range(1800, 0) - 900;
        phi0 = $urandom_range(PhiPeriod - 1, 0) - PhiHalf;
        axis_eta.push_back(eta0);
        axis_phi.push_back(phi0);
        n_particles = $urandom_range(16, 4);
        for (int i = 0; i < n_particles; i++) begin
          int eta;
          int phi;
          int pt;
          int what;
          bit q;
          eta = eta0 + tri_offset(40);
          phi = phi0 + tri_offset(40);
          pt = 8 + (($urandom_range(1023, 0) * $urandom_range(1023, 0)) >> 9);
          q = 1'($urandom);
          what = $urandom_range(99, 0);
          if (what < 55) begin
            add(KindTrk, pt, eta, phi, zpv + tri_offset(8), q, 0);
            if ($urandom_range(4, 0) != 0)
              add(KindClu, pt * $urandom_range(160, 40) / 100, eta + tri_offset(6),
                  phi + tri_offset(6), 0, 0, 0);
          end else if (what < 65) begin
            add(KindTrk, pt, eta, phi, zpv + tri_offset(8), q, 0);
            add(KindClu, pt * $urandom_range(125, 80) / 100, eta + tri_offset(4), phi + tri_offset(4
                ), 0, 0, 1);
          end else if (what < 80) begin
            add(KindClu, pt, eta, phi, 0, 0, 1);
          end else if (what < 95) begin
            add(KindClu, pt, eta, phi, 0, 0, 0);
          end else begin
            add(KindTrk, pt, eta, phi, zpv + tri_offset(8), q, 0);
            add(KindMu, pt * $urandom_range(110, 90) / 100, eta + tri_offset(12), phi + tri_offset(
                12), zpv, q, 0);
          end
        end
      end
      for (int j = 0; j < n_taus; j++) add_tau(axis_eta, axis_phi);
    endfunction

    // Primary charged hadron with a hadronic cluster right beside it, so that
    // the track links to that cluster rather than to a photon of the strip
    function void add_prong(int pt, int eta, int phi, bit negative);
      add(KindTrk, pt, eta, phi, zpv + tri_offset(4), negative, 0);
      add(KindClu, pt * $urandom_range(90, 30) / 100, eta + tri_offset(1), phi + tri_offset(1), 0, 0, 0);
    endfunction

    // Visible products of a hadronic tau decay, 90 units or more in eta or phi
    // from every other axis, so that no jet particle reaches its signal cone
    // or strip. The photons of neutral pions sit 6 to 20 units off in phi,
    // inside the default strip and further from the prong than its own
    // cluster, so the track never links to them.
    function void add_tau(ref int axis_eta[$], ref int axis_phi[$]);
      tau_decay_t tau;
      int eta0;
      int phi0;
      int kind;
      bit negative;
      bit apart;
      for (int tries = 0; tries < 32; tries++) begin
        eta0 = $urandom_range(1800, 0) - 900;
        phi0 = $urandom_range(PhiPeriod - 1, 0) - PhiHalf;
        apart = 1;
        foreach (axis_eta[i])
        if (eta0 - axis_eta[i] < 90 && axis_eta[i] - eta0 < 90 && wrap_phi(phi0 - axis_phi[i]) < 90 &&
            wrap_phi(axis_phi[i] - phi0) < 90)
          apart = 0;
        if (apart) break;
      end
      axis_eta.push_back(eta0);
      axis_phi.push_back(phi0);

      tau.pt = 80 + (($urandom_range(1023, 0) * $urandom_range(1023, 0)) >> 10);
      tau.eta = clamp(eta0, -1023, 1023);
      tau.phi = wrap_phi(phi0);
      negative = 1'($urandom);
      kind = $urandom_range(99, 0);
      if (kind < 30) begin
        tau.mode = `BRM_TAU_MODE_ONE;
        tau.prongs = 1;
        add_prong(tau.pt, eta0, phi0, negative);
      end else if (kind < 75) begin
        int prong;
        int rest;
        int photons;
        tau.mode = `BRM_TAU_MODE_ONE_PI0;
        tau.prongs = 1;
        prong = tau.pt * $urandom_range(75, 35) / 100;
        add_prong(prong, eta0, phi0, negative);
        rest = tau.pt - prong;
        photons = $urandom_range(2, 1);
        for (int i = 0; i < photons; i++) begin
          int share;
          share = (i == photons - 1) ? rest : rest * $urandom_range(70, 40) / 100;
          add(KindClu, share, eta0 + tri_offset(3), phi0 + ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(20, 6),
              0, 0, 1);
          rest -= share;
        end
      end else begin
        // The leading prong takes 40 % or more, and the other two lie within
        // 8 units of it, inside the default signal cone
        int share[3];
        int odd;
        tau.mode = `BRM_TAU_MODE_THREE;
        tau.prongs = 3;
        share[0] = tau.pt * $urandom_range(55, 40) / 100;
        share[1] = (tau.pt - share[0]) * $urandom_range(65, 50) / 100;
        share[2] = tau.pt - share[0] - share[1];
        odd = $urandom_range(2, 0);
        add_prong(share[0], eta0, phi0, negative);
        for (int i = 1; i < 3; i++)
          add_prong(share[i], eta0 + tri_offset(8), phi0 + tri_offset(8), (i == odd) ? !negative : negative);
      end
      taus.push_back(tau);
    endfunction

    // Jets, and pile-up vertices that each give a few soft tracks at their own z
    // with soft neutral clusters beside them. The neutrals sit 25 to 45 units off
    // in phi, mostly outside the link cone, so most of them stay neutral candidates.
    function void accuracy_event();
      for (int t = 0; t < 3; t++) objs[t].delete();
      zpv = $urandom_range(200, 0) - $urandom_range(200, 0);
      add_jets();
      for (int v = 0; v < pileup; v++) begin
        int z;
        int eta0;
        int phi0;
        z = $urandom_range(300, 0) - $urandom_range(300, 0);
        eta0 = $urandom_range(1800, 0) - 900;
        phi0 = $urandom_range(PhiPeriod - 1, 0) - PhiHalf;
        repeat ($urandom_range(
            4, 1
        )) begin
          int eta;
          int phi;
          eta = eta0 + tri_offset(60);
          phi = phi0 + tri_offset(60);
          add(KindTrk, 2 + (($urandom_range(63, 0) * $urandom_range(63, 0)) >> 7), eta, phi,
              z + tri_offset(4), 1'($urandom), 0);
          if ($urandom_range(1, 0) == 0) begin
            add(KindClu, 2 + (($urandom_range(47, 0) * $urandom_range(47, 0)) >> 6),
                eta + tri_offset(30), phi + ($urandom_range(1, 0) ? 1 : -1) * $urandom_range(45, 25
                ), 0, 0, $urandom_range(2, 0) != 0);
          end
        end
      end
    endfunction

    // Every object of the event in the core of one region
    function void one_region_event(int region);
      int sector;
      int band;
      int eta_lo;
      int eta_hi;
      for (int t = 0; t < 3; t++) objs[t].delete();
      zpv = 0;
      sector = region / 3;
      band = region % 3;
      eta_lo = (band == 0) ? -1023 : (band == 1) ? -EtaSplit : EtaSplit;
      eta_hi = (band == 0) ? -EtaSplit - 1 : (band == 1) ? EtaSplit - 1 : 1023;
      for (int kind = 0; kind < 3; kind++) begin
        int n;
        n = (kind == KindTrk) ? NTrk * `BRM_MAX_OBJ : (kind == KindClu) ? NClu * `BRM_MAX_OBJ :
            `BRM_N_MU_LINKS * `BRM_MAX_MU_OBJ;
        for (int i = 0; i < n; i++) begin
          add(kind, ($urandom_range(3, 0) == 0) ? 50 : rand_pt(1, 2000), $urandom_range(
              eta_hi, eta_lo), SectorW * sector + $urandom_range(SectorW - 1, 0) - PhiHalf,
              tri_offset(30), 1'($urandom), 1'($urandom));
        end
      end
    endfunction

    // Five to eight muons in the core of one region over a physics event, each
    // beside a primary track of its own that is sure to leave. The muons share
    // every pT bit above the lowest two, so those two bits and the key pick the
    // four that the region keeps, and with them which tracks leave as muons.
    function void muon_event(int region);
      int sector;
      int band;
      int eta_mid;
      int base;
      int spots[$];
      int eta;
      int phi;
      physics_event();
      sector = region / 3;
      band = region % 3;
      eta_mid = (band == 0) ? -600 : (band == 1) ? 0 : 600;
      base = 4 * $urandom_range(250, 2);
      for (int i = 0; i < 8; i++) spots.push_back(i);
      spots.shuffle();
      repeat (8 - $urandom_range(8, 5)) void'(spots.pop_back());

      // Spots 92 units apart in eta and 120 in phi, at least twice the radius
      // of the default muon cone
      foreach (spots[i]) begin
        eta = eta_mid - 138 + 92 * (spots[i] % 4) + tri_offset(4);
        phi = SectorW * sector - PhiHalf + 60 + 120 * (spots[i] / 4) + tri_offset(4);
        add(KindMu, base + $urandom_range(3, 0), eta, phi, zpv, 1'($urandom), 0);
        add(KindTrk, 2400 + 200 * spots[i] + $urandom_range(199, 0), eta + tri_offset(6),
            phi + tri_offset(6), zpv + tri_offset(4), 1'($urandom), 0);
      end
    endfunction

    // Header, objects and trailer with TVALID gaps, all within the event window
    function void pack_link(brm_event ev, int k, bit [63:0] words[$], int hdr_t, bit dense);
      bit [31:0] crc;
      beat_t b;
      int t;
      int slack;
      ev.beats[k].delete();
      crc = crc32_word(`BRM_CRC32_INIT, header_word(ev.id, ev.slot));
      foreach (words[i]) crc = crc32_word(crc, words[i]);
      slack = EvtLast - hdr_t - (words.size() + 1);
      t = hdr_t;
      b.t = t;
      b.data = header_word(ev.id, ev.slot);
      b.last = 0;
      ev.beats[k].push_back(b);
      for (int i = 0; i <= words.size(); i++) begin
        t++;
        if (!dense && slack > 0 && $urandom_range(3, 0) == 0) begin
          int gap;
          gap = $urandom_range((slack > 3) ? 3 : slack, 1);
          t += gap;
          slack -= gap;
        end
        b.t = t;
        b.data = (i < words.size()) ? words[i] : trailer_word(crc);
        b.last = (i == words.size());
        ev.beats[k].push_back(b);
      end
    endfunction

    function void pack_vertex(brm_event ev);
      beat_t b;
      ev.beats[VtxLink].delete();
      b.t = $urandom_range(EvtLast, ev.start_off);
      b.data = vertex_word(zpv, zpv_valid, ev.id);
      b.last = 1;
      ev.beats[VtxLink].push_back(b);
    endfunction

    // Spread the objects over the links of their type
    function void pack_event(brm_event ev);
      bit [63:0] words[NObjLinks][$];
      int first;
      int n_links;
      int k;
      for (int kind = 0; kind < 3; kind++) begin
        first  = (kind == KindTrk) ? 0 : (kind == KindClu) ? NTrk : NTrk + NClu;
        n_links = (kind == KindTrk) ? NTrk : (kind == KindClu) ? NClu : `BRM_N_MU_LINKS;
        objs[kind].shuffle();
        foreach (objs[kind][i]) begin
          k = first + $urandom_range(n_links - 1, 0);
          for (int tries = 0; tries < n_links && words[k].size() >= link_limit(k); tries++)
          k = first + (k - first + 1) % n_links;
          if (words[k].size() < link_limit(k)) words[k].push_back(object_word(objs[kind][i]));
        end
        if (full) begin
          for (k = first; k < first + n_links; k++) begin
            while (words[k].size() < link_limit(
                k
            )) begin
              gobj_t o;
              o.kind = kind;
              o.pt = ($urandom_range(3, 0) == 0) ? 12 : rand_pt(1, 80);
              o.eta = $urandom_range(2046, 0) - 1023;
              o.phi = $urandom_range(PhiPeriod - 1, 0) - PhiHalf;
              o.z0 = $urandom_range(800, 0) - 400;
              o.charge = 1'($urandom);
              o.em = (kind == KindClu) ? 1'($urandom) : 1'b0;
              words[k].push_back(object_word(o));
            end
          end
        end
      end
      for (k = 0; k < NObjLinks; k++)
      pack_link(ev, k, words[k], hdr_off[k], $urandom_range(1, 0) == 0);
      pack_vertex(ev);
    endfunction

    function brm_event new_event(longint t0);
      brm_event ev;
      ev = new(seq, next_id, slot, t0, min_off);
      seq++;
      next_id += `BRM_N_SLOTS;
      zpv_valid = 1;
      return ev;
    endfunction

    // The z0 field keeps its value when the valid bit is clear, so that a design
    // that ignores the bit would cut on it and tag some tracks pile-up
    function void draw_vertex_valid();
      zpv_valid = $urandom_range(NoVertexOdds - 1, 0) != 0;
    endfunction

    function brm_event physics(longint t0);
      brm_event ev;
      ev = new_event(t0);
      physics_event();
      ev.taus = taus;
      draw_vertex_valid();
      pack_event(ev);
      return ev;
    endfunction

    function brm_event accuracy(longint t0);
      brm_event ev;
      ev = new_event(t0);
      ev.kind = "accuracy";
      accuracy_event();
      draw_vertex_valid();
      pack_event(ev);
      return ev;
    endfunction

    function brm_event one_region(longint t0, int region);
      brm_event ev;
      ev = new_event(t0);
      ev.kind = $sformatf("one_region_%0d", region);
      one_region_event(region);
      pack_event(ev);
      return ev;
    endfunction

    function brm_event muon(longint t0, int region);
      brm_event ev;
      ev = new_event(t0);
      ev.kind = "muon_cap";
      muon_event(region);
      draw_vertex_valid();
      pack_event(ev);
      return ev;
    endfunction

    // Event from a hand-built object list, placed on the links in order
    function brm_event directed(longint t0, string kind);
      brm_event ev;
      ev = new_event(t0);
      ev.kind = kind;
      pack_event(ev);
      return ev;
    endfunction

    // Physics event with exactly count objects on link k, sent back to back
    function brm_event link_count(longint t0, int k, int count);
      brm_event ev;
      ev = physics(t0);
      ev.kind = $sformatf("link_%0d_count_%0d", k, count);
      repack_words(ev, k, count - (ev.beats[k].size() - 2), ev.beats[k][0].t);
      return ev;
    endfunction

    // Link errors, applied to a packed event
    function int pick_link(int first, int count);
      return first + $urandom_range(count - 1, 0);
    endfunction

    function void repack_words(brm_event ev, int k, int extra, int hdr_t);
      bit [63:0] words[$];
      gobj_t o;
      for (int i = 1; i < ev.beats[k].size() - 1; i++) words.push_back(ev.beats[k][i].data);
      repeat (extra) begin
        o.kind = link_kind(k);
        o.pt = rand_pt(1, 500);
        o.eta = $urandom_range(2046, 0) - 1023;
        o.phi = $urandom_range(PhiPeriod - 1, 0) - PhiHalf;
        o.z0 = 0;
        o.charge = 0;
        o.em = 0;
        words.push_back(object_word(o));
      end
      pack_link(ev, k, words, hdr_t, 1);
    endfunction

    function void inject(brm_event ev, string what);
      int k;
      int i;
      int bit_index;
      beat_t b;
      ev.kind = what;
      k = pick_link(0, NObjLinks);
      bit_index = 0;
      case (what)
        "crc_object": begin
          if (ev.beats[k].size() < 3) begin
            ev.beats[k][ev.beats[k].size()-1].data[0] ^= 1'b1;
          end else begin
            i = $urandom_range(ev.beats[k].size() - 2, 1);
            bit_index = $urandom_range(46, 0);
            ev.beats[k][i].data[bit_index] ^= 1'b1;
          end
        end
        "crc_trailer": begin
          bit_index = $urandom_range(31, 0);
          ev.beats[k][ev.beats[k].size()-1].data[bit_index] ^= 1'b1;
        end
        "missing_header": void'(ev.beats[k].pop_front());
        "late_header": repack_words(ev, k, 0, $urandom_range(10, 8));
        "missing_trailer": void'(ev.beats[k].pop_back());
        "too_many":
        repack_words(ev, k, link_limit(k) + $urandom_range(2, 1) - (ev.beats[k].size() - 2),
                     ev.beats[k][0].t);
        "header_last": ev.beats[k][0].last = 1;
        "header_id": begin
          bit [31:0] crc;
          bit_index = $urandom_range(31, 0);
          ev.beats[k][0].data[bit_index] ^= 1'b1;
          crc = `BRM_CRC32_INIT;
          for (i = 0; i < ev.beats[k].size() - 1; i++) crc = crc32_word(crc, ev.beats[k][i].data);
          ev.beats[k][ev.beats[k].size()-1].data[`BRM_TRL_CRC] = crc;
        end
        "header_slot": begin
          bit [31:0] crc;
          ev.beats[k][0].data[`BRM_HDR_SLOT] = ev.slot + 3'($urandom_range(5, 1));
          crc = `BRM_CRC32_INIT;
          for (i = 0; i < ev.beats[k].size() - 1; i++) crc = crc32_word(crc, ev.beats[k][i].data);
          ev.beats[k][ev.beats[k].size()-1].data[`BRM_TRL_CRC] = crc;
        end
        "trailer_marker": ev.beats[k][ev.beats[k].size()-1].data[`BRM_TRL_MARK] = 8'h5B;
        "stray_closed", "stray_late", "stray_between": begin
          int lo;
          int hi;
          logic [31:0] data_high;
          logic [31:0] data_low;
          lo = (what == "stray_closed") ? ev.beats[k][ev.beats[k].size()-1].t + 1 :
               (what == "stray_late") ? EvtLast + 1 : TFlags + 4;
          hi = (what == "stray_closed") ? EvtLast : (what == "stray_late") ? late_last : EventPeriod - 5;
          if (lo > hi) begin
            repack_words(ev, k, 0, ev.beats[k][0].t);
            lo = ev.beats[k][ev.beats[k].size()-1].t + 1;
          end
          b.t = $urandom_range(hi, lo);
          data_high = $urandom;
          data_low = $urandom;
          b.data = {data_high, data_low};
          b.last = 1'($urandom);
          ev.beats[k].push_back(b);
        end
        "vertex_missing": ev.beats[VtxLink].delete();
        "vertex_repeated": begin
          b   = ev.beats[VtxLink][0];
          b.t = (b.t == EvtLast) ? b.t - 1 : $urandom_range(EvtLast, b.t + 1);
          ev.beats[VtxLink].push_back(b);
        end
        "vertex_crc": begin
          bit_index = $urandom_range(55, 0);
          ev.beats[VtxLink][0].data[bit_index] ^= 1'b1;
        end
        "vertex_id": begin
          bit_index = $urandom_range(255, 1);
          ev.beats[VtxLink][0].data[`BRM_VTX_ID] += 8'(bit_index);
          ev.beats[VtxLink][0].data[`BRM_VTX_CRC] =
              crc8_vtx(ev.beats[VtxLink][0].data[`BRM_VTX_CRC_COVER]);
        end
        "vertex_nolast": ev.beats[VtxLink][0].last = 0;
        "vertex_late": ev.beats[VtxLink][0].t = $urandom_range(late_last, EvtLast + 1);
        default: $fatal(1, "unknown error kind %s", what);
      endcase
      for (int j = 0; j < NLinks; j++) ev.sort_link(j);
    endfunction
  endclass

  // Link driver: per-cycle values of the instance inputs
  class brm_link_driver;
    typedef struct {
      longint cycle;
      bit [63:0] data;
      bit last;
    } abs_beat_t;

    abs_beat_t queue[NLinks][$];
    brm_event starts[$];

    bit [NObjLinks*64-1:0] obj_tdata;
    bit [NObjLinks-1:0] obj_tvalid;
    bit [NObjLinks-1:0] obj_tlast;
    bit [63:0] vtx_tdata;
    bit vtx_tvalid;
    bit vtx_tlast;
    bit evt_valid;
    bit [31:0] evt_id;
    bit [2:0] evt_slot;
    bit [2:0] evt_offset;
    brm_event started;

    function void add(brm_event ev);
      abs_beat_t a;
      for (int k = 0; k < NLinks; k++) begin
        foreach (ev.beats[k][i]) begin
          a.cycle = ev.t0 + ev.beats[k][i].t;
          a.data  = ev.beats[k][i].data;
          a.last  = ev.beats[k][i].last;
          queue[k].push_back(a);
        end
      end
      starts.push_back(ev);
    endfunction

    function void flush();
      for (int k = 0; k < NLinks; k++) queue[k].delete();
      starts.delete();
    endfunction

    function bit idle();
      if (starts.size() != 0) return 0;
      for (int k = 0; k < NLinks; k++) if (queue[k].size() != 0) return 0;
      return 1;
    endfunction

    function void drive(longint cycle);
      obj_tvalid = '0;
      obj_tlast = '0;
      obj_tdata = '0;
      vtx_tvalid = 0;
      vtx_tlast = 0;
      vtx_tdata = '0;
      evt_valid = 0;
      started = null;
      for (int k = 0; k < NLinks; k++) begin
        while (queue[k].size() != 0 && queue[k][0].cycle < cycle) void'(queue[k].pop_front());
        if (queue[k].size() != 0 && queue[k][0].cycle == cycle) begin
          if (k == VtxLink) begin
            vtx_tvalid = 1;
            vtx_tdata  = queue[k][0].data;
            vtx_tlast  = queue[k][0].last;
          end else begin
            obj_tvalid[k] = 1;
            obj_tdata[64*k+:64] = queue[k][0].data;
            obj_tlast[k] = queue[k][0].last;
          end
          void'(queue[k].pop_front());
        end
      end
      while (starts.size() != 0 && starts[0].t0 + starts[0].start_off < cycle)
      void'(starts.pop_front());
      if (starts.size() != 0 && starts[0].t0 + starts[0].start_off == cycle) begin
        evt_valid = 1;
        evt_id = starts[0].start_id;
        evt_slot = starts[0].start_slot;
        evt_offset = 3'(starts[0].start_off);
        started = starts.pop_front();
      end else begin
        evt_id = $urandom;
        evt_slot = 3'($urandom);
        evt_offset = 3'($urandom);
      end
    endfunction
  endclass

  // Coverage counters
  class brm_coverage;
    int kinds[string];
    int flag_bits[16];
    int occupancy[3][5];
    int held_by[5];
    int types[8];
    int full_regions;
    int empty_regions;
    int truncated_regions;
    int muon_linked;
    int muon_caps;
    int muon_caps_low_bits;
    int electrons;
    int residuals;
    int residuals_cut;
    int clusters_free;
    int offsets[8];
    int parity[2];
    int vertex_clear;
    int vertex_clear_unflagged;
    int tracks_kept_primary;

    function void sample (brm_event ev, brm_result res, bit [15:0] flags);
      int bin;
      int lim;
      if (kinds.exists(ev.kind)) kinds[ev.kind]++;
      else kinds[ev.kind] = 1;
      for (int i = 0; i < 16; i++) if (flags[i]) flag_bits[i]++;
      for (int k = 0; k < NObjLinks; k++) begin
        lim = link_limit(k);
        if (res.forwarded[k] == 0) bin = 0;
        else if (res.forwarded[k] == lim) bin = 4;
        else if (res.forwarded[k] < lim / 3) bin = 1;
        else if (res.forwarded[k] < 2 * lim / 3) bin = 2;
        else bin = 3;
        occupancy[link_kind(k)][bin]++;
      end
      for (int i = 0; i < 5; i++) held_by[i] += res.held_by[i];
      for (int i = 0; i < 8; i++) types[i] += res.type_out[i];
      for (int r = 0; r < NRegions; r++) begin
        if (res.cands_out[r] == RegionBeats) full_regions++;
        if (res.cands_out[r] == 0) empty_regions++;
        if (res.drops[r][0] + res.drops[r][1] + res.drops[r][2] != 0) truncated_regions++;
      end
      muon_linked += res.muon_linked;
      muon_caps += res.muon_caps;
      muon_caps_low_bits += res.muon_caps_low_bits;
      electrons += res.electrons;
      residuals += res.residuals;
      residuals_cut += res.residuals_cut;
      clusters_free += res.clusters_free;
      offsets[ev.start_off]++;
      parity[flags[`BRM_FLAG_EPOCH]]++;
      if (res.vertex_clear) begin
        vertex_clear++;
        if (!flags[`BRM_FLAG_ERROR]) begin
          vertex_clear_unflagged++;
          tracks_kept_primary += res.tracks_kept_primary;
        end
      end
    endfunction

    function void report();
      string s;
      $display("coverage: event kinds");
      foreach (kinds[k]) $display("coverage:   %-22s %0d", k, kinds[k]);
      $display(
          "coverage: flags err %0d crc %0d framing %0d id %0d vertex %0d overrun %0d subst %0d trunc %0d epoch0/1 %0d/%0d",
          flag_bits[0], flag_bits[1], flag_bits[2], flag_bits[3], flag_bits[4], flag_bits[5],
          flag_bits[6], flag_bits[7], parity[0], parity[1]);
      for (int t = 0; t < 3; t++) begin
        $display("coverage: %s link occupancy empty %0d low %0d mid %0d high %0d at limit %0d",
                 (t == 0) ? "track" : (t == 1) ? "cluster" : "muon", occupancy[t][0],
                 occupancy[t][1], occupancy[t][2], occupancy[t][3], occupancy[t][4]);
      end
      $display("coverage: objects held by 1/2/3/4 regions %0d/%0d/%0d/%0d", held_by[1], held_by[2],
               held_by[3], held_by[4]);
      $display("coverage: output types charged %0d electron %0d muon %0d neutral %0d photon %0d",
               types[1], types[2], types[3], types[4], types[5]);
      $display("coverage: regions full %0d empty %0d truncated %0d", full_regions, empty_regions,
               truncated_regions);
      $display(
          "coverage: muon-linked tracks %0d electrons %0d residuals %0d cut %0d unlinked clusters %0d",
          muon_linked, electrons, residuals, residuals_cut, clusters_free);
      $display(
          "coverage: regions over the muon cap %0d, decided by the two lowest pT bits or the key %0d",
          muon_caps, muon_caps_low_bits);
      s = "";
      for (int i = 0; i < 8; i++) s = {s, $sformatf(" %0d", offsets[i])};
      $display("coverage: start offsets 0..7:%s", s);
      $display(
          "coverage: vertex valid clear in %0d checked events, %0d unflagged, %0d region tracks primary by the clear bit alone",
          vertex_clear, vertex_clear_unflagged, tracks_kept_primary);
    endfunction
  endclass

  localparam longint CycleNever = -(longint'(1) << 40);
  localparam longint CycleForever = longint'(1) << 40;

  // Configuration epochs of one instance, predicted from the commit rule. The
  // copy cycles are worked out again at every query from the requests and the
  // reset intervals, because a later reset can end a drain early and the chip
  // testbench hears of a request only when its APB write ends.
  class brm_epoch_tracker;
    int cfg_index[$];
    longint request_cycle[$];
    longint copy_cycle[$];

    // Datapath reset of the instance, first and last cycle in reset
    longint reset_first[$];
    longint reset_last[$];
    bit in_reset;

    function new();
      reset_config(0);
    endfunction

    // Both resets together: one epoch with the default bank
    function void reset_config(int index);
      cfg_index.delete();
      request_cycle.delete();
      copy_cycle.delete();
      cfg_index.push_back(index);
      request_cycle.push_back(CycleNever);
      copy_cycle.push_back(CycleNever);
    endfunction

    function int size();
      return cfg_index.size();
    endfunction

    // cfg_commit_req rises at the instance in this cycle
    function void request(int index, longint cycle);
      cfg_index.push_back(index);
      request_cycle.push_back(cycle);
      copy_cycle.push_back(cycle);
    endfunction

    // Datapath reset of the instance from this cycle on
    function void datapath_reset(bit active, longint cycle);
      if (active && !in_reset) begin
        reset_first.push_back(cycle);
        reset_last.push_back(CycleForever);
      end else if (!active && in_reset) begin
        reset_last[reset_last.size()-1] = cycle - 1;
      end
      in_reset = active;
    endfunction

    local function bit reset_at(longint cycle);
      foreach (reset_first[i]) if (reset_first[i] <= cycle && cycle <= reset_last[i]) return 1;
      return 0;
    endfunction

    local function longint first_reset_from(longint cycle);
      longint first;
      longint found;
      found = CycleForever;
      foreach (reset_first[i]) begin
        first = (reset_first[i] > cycle) ? reset_first[i] : cycle;
        if (first <= reset_last[i] && first < found) found = first;
      end
      return found;
    endfunction

    // A copy waits for the drain of the previous one. The drain ends
    // BRM_COMMIT_DRAIN cycles after that copy, or in the cycle after the
    // instance is first seen in reset, and a copy made in reset starts none.
    local function void resolve();
      longint drain_end;
      longint reset_cut;
      drain_end = CycleNever;
      for (int i = 1; i < cfg_index.size(); i++) begin
        copy_cycle[i] = (request_cycle[i] > drain_end) ? request_cycle[i] : drain_end;
        if (reset_at(copy_cycle[i])) begin
          drain_end = copy_cycle[i] + 1;
        end else begin
          drain_end = copy_cycle[i] + `BRM_COMMIT_DRAIN;
          reset_cut = first_reset_from(copy_cycle[i] + 1);
          if (reset_cut + 1 < drain_end) drain_end = reset_cut + 1;
        end
      end
    endfunction

    // s_apb_presetn from this cycle drops a copy that has not happened before
    // it. Returns 1 when this instance had not copied yet.
    function bit abandon(longint cycle);
      int n;
      n = cfg_index.size() - 1;
      resolve();
      if (n == 0 || copy_cycle[n] < cycle) return 0;
      void'(cfg_index.pop_back());
      void'(request_cycle.pop_back());
      void'(copy_cycle.pop_back());
      return 1;
    endfunction

    // Position of the copy that an event started at the instance in this cycle
    // uses. An event started in the copy cycle still has the old one.
    function int position(longint start);
      int found;
      resolve();
      found = 0;
      for (int i = 1; i < cfg_index.size(); i++) if (copy_cycle[i] < start) found = i;
      return found;
    endfunction

    function longint copy_at(int n);
      resolve();
      return copy_cycle[n];
    endfunction

    function longint latest_copy();
      return copy_at(cfg_index.size() - 1);
    endfunction
  endclass

  // Scoreboard: expected events, epochs, output checks and counters
  class brm_scoreboard;
    brm_model model;
    brm_coverage cov;
    brm_event pending[$];

    brm_event current;
    brm_result expected;
    bit [47:0] expected_tuser;
    int beat;
    bit [63:0] observed[NStreams][OutBeats];

    // Configuration epochs
    brm_cfg shadow;
    brm_cfg epoch_cfg[$];
    brm_epoch_tracker epochs;
    int acks;
    bit commit_pending;
    longint commit_cycle;
    int parity0;
    int last_epoch;
    int last_position;
    bit presetn_low;
    longint now;

    // Port timing, instance or chip
    int out_first;
    int latency;

    // Measurements
    longint latency_min;
    longint latency_max;
    longint first_start;
    longint last_start;
    longint start_gap_min;
    longint start_gap_max;
    brm_event last_out;
    longint last_out_cycle;
    longint out_gap_min;
    longint out_gap_max;
    int back_to_back;
    int events_started;
    int events_out;
    int events_flagged;
    int beats_out;
    int unique_checked;

    // Counter image
    longint cnt_events;
    longint cnt_flagged;
    longint cnt_overruns;
    longint cnt_link_err[NLinks][3];
    longint cnt_trunc[NRegions][3];

    function new();
      model = new();
      cov = new();
      out_first = TOutFirst;
      latency = InstLatency;
      shadow = new();
      epochs = new();
      cfg_reset();
      latency_min   = 1 << 30;
      latency_max   = -1;
      first_start   = -1;
      start_gap_min = 1 << 30;
      start_gap_max = -1;
      out_gap_min   = 1 << 30;
      out_gap_max   = -1;
      clear_counters();
    endfunction

    function void clear_counters();
      cnt_events   = 0;
      cnt_flagged  = 0;
      cnt_overruns = 0;
      for (int k = 0; k < NLinks; k++) for (int e = 0; e < 3; e++) cnt_link_err[k][e] = 0;
      for (int r = 0; r < NRegions; r++) for (int t = 0; t < 3; t++) cnt_trunc[r][t] = 0;
    endfunction

    function void cfg_reset();
      epoch_cfg.delete();
      epoch_cfg.push_back(shadow.copy());
      epoch_cfg[0].set_defaults();
      epochs.reset_config(0);
      acks = 0;
      commit_pending = 0;
      parity0 = -1;
      last_epoch = 0;
      last_position = 0;
    endfunction

    // Hooks from the test
    function void on_start(brm_event ev, longint cycle);
      ev.start_cycle = cycle;
      pending.push_back(ev);
      events_started++;
      cnt_events++;
      if (first_start >= 0) begin
        if (cycle - last_start < start_gap_min) start_gap_min = cycle - last_start;
        if (cycle - last_start > start_gap_max) start_gap_max = cycle - last_start;
      end else begin
        first_start = cycle;
      end
      last_start = cycle;
    endfunction

    function void on_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      if (presetn_low) return;
      shadow.write(addr, data, strb);
    endfunction

    // cfg_commit_req rises in this cycle
    function void on_commit_req(longint cycle);
      epoch_cfg.push_back(shadow.copy());
      epochs.request(epoch_cfg.size() - 1, cycle);
      commit_pending = 1;
      commit_cycle   = cycle;
    endfunction

    // First cycle in which m_commit_ack is seen high, the cycle after the copy
    function void on_commit_ack(longint cycle);
      if (cycle != epochs.latest_copy() + 1)
        $fatal(
            1,
            "m_commit_ack at cycle %0d for the request at %0d, copy predicted at %0d",
            cycle,
            commit_cycle,
            epochs.latest_copy()
        );
      acks++;
      commit_pending = 0;
    endfunction

    function void on_presetn();
      shadow.set_defaults();
      if (commit_pending && epochs.abandon(now + 1)) void'(epoch_cfg.pop_back());
      commit_pending = 0;
    endfunction

    // Instance in reset or running from this cycle on
    function void on_datapath_reset(bit active, longint cycle);
      epochs.datapath_reset(active, cycle);
    endfunction

    function void on_rst();
      pending.delete();
      current = null;
      last_out = null;
      clear_counters();
      first_start = -1;
    endfunction

    function bit idle();
      return pending.size() == 0 && current == null;
    endfunction

    local function void fail(string what, int stream, int b, bit [63:0] exp_word,
                             bit [63:0] obs_word, bit [47:0] obs_tuser);
      int region;
      $display("MISMATCH: %s", what);
      if (current != null) begin
        current.print();
        $display("  expected flags %s, config %s", flag_text(expected.flags),
                 epoch_cfg[last_epoch].text());
        $display("  expected TUSER %012h observed %012h", expected_tuser, obs_tuser);
        if (stream >= 0) begin
          region = 3 * stream + b / RegionBeats;
          $display("  stream %0d beat %0d (region %0d): expected %016h observed %016h", stream, b,
                   region, exp_word, obs_word);
          for (
              int i = RegionBeats * (b / RegionBeats); i < RegionBeats * (b / RegionBeats + 1); i++
          )
          $display(
              "    beat %2d expected %016h observed %016h%s",
              i,
              expected.words[stream][i],
              (i <= b) ? observed[stream][i] : 64'h0,
              (i > b) ? " (not yet seen)" : ""
          );
        end
      end
      $fatal(1, "scoreboard mismatch");
    endfunction

    // Position of the copy the event uses, -1 when its parity does not fit
    local function int choose_epoch(brm_event ev, bit parity);
      int e;
      e = epochs.position(ev.start_cycle);
      if (parity0 < 0) parity0 = int'(parity) ^ (e & 1);
      if (e < last_position || ((parity0 ^ e) & 1) != int'(parity)) return -1;
      return e;
    endfunction

    // One output cycle
    function void sample (longint cycle, bit [NStreams*64-1:0] tdata, bit [NStreams-1:0] tvalid,
                          bit [NStreams-1:0] tlast, bit [NStreams*48-1:0] tuser, bit ran_last);
      bit [47:0] tuser0;
      int e;
      now = cycle;
      if (!ran_last) begin
        if (tvalid != 0)
          fail($sformatf("TVALID %b at cycle %0d, instance in reset in the cycle before", tvalid,
                         cycle), -1, 0, 0, 0, 0);
        return;
      end

      if (tvalid == 0) begin
        if (current != null)
          fail($sformatf("output stopped after beat %0d at cycle %0d", beat - 1, cycle), -1, 0, 0,
               0, 0);
        if (pending.size() != 0 && cycle > pending[0].t0 + out_first) begin
          current = pending[0];
          fail($sformatf(
               "no output for event %0d id %08h, beat 0 due at cycle %0d",
               pending[0].seq,
               pending[0].id,
               pending[0].t0 + out_first
               ), -1, 0, 0, 0, 0);
        end
        return;
      end
      if (tvalid != {NStreams{1'b1}})
        fail($sformatf("streams not aligned, TVALID %b at cycle %0d", tvalid, cycle), -1, 0, 0, 0,
             0);

      tuser0 = tuser[47:0];
      if (current == null) begin
        if (pending.size() == 0)
          fail($sformatf("output beat with no event expected at cycle %0d, TUSER %012h", cycle,
                         tuser0), -1, 0, 0, 0, tuser0);
        current = pending.pop_front();
        beat = 0;
        e = choose_epoch(current, tuser0[32+`BRM_FLAG_EPOCH]);
        if (e < 0) begin
          expected = model.predict(current, epoch_cfg[last_epoch], tuser0[32+`BRM_FLAG_EPOCH]);
          e = epochs.position(current.start_cycle);
          fail($sformatf(
               "epoch parity %0d not expected: start at cycle %0d uses copy %0d made at cycle %0d, last copy used %0d",
               tuser0[32+`BRM_FLAG_EPOCH],
               current.start_cycle,
               e,
               epochs.copy_at(e),
               last_position
               ), -1, 0, 0, 0, tuser0);
        end
        last_position = e;
        last_epoch = epochs.cfg_index[e];
        expected = model.predict(current, epoch_cfg[last_epoch], tuser0[32+`BRM_FLAG_EPOCH]);
        expected_tuser = {expected.flags, current.start_id};
        if (cycle != current.t0 + out_first) begin
          fail($sformatf(
               "beat 0 at cycle %0d, expected T0 %0d + %0d = %0d",
               cycle,
               current.t0,
               out_first,
               current.t0 + out_first
               ), -1, 0, 0, 0, tuser0);
        end
        check_spacing(cycle);
      end

      for (int s = 0; s < NStreams; s++) begin
        observed[s][beat] = tdata[64*s+:64];

        // Directed events are also held to their own expectation, not only the model's
        if (current.expected_errors >= 0) begin
          if (int'(tuser[48*s+32+:7]) != current.expected_errors)
            fail($sformatf("TUSER bits 38:32 on stream %0d beat %0d, directed event expects %07b",
                           s, beat, 7'(current.expected_errors)), -1, 0, 0, 0, tuser[48*s+:48]);
          if (current.expected_errors != 0 && tdata[64*s+:64] != 64'h0)
            fail($sformatf("flagged directed event, stream %0d beat %0d not null", s, beat), s,
                 beat, 64'h0, tdata[64*s+:64], tuser[48*s+:48]);
        end

        if (tuser[48*s+:48] != expected_tuser)
          fail($sformatf("TUSER on stream %0d beat %0d", s, beat), -1, 0, 0, 0, tuser[48*s+:48]);
        if (tlast[s] != (beat == OutBeats - 1))
          fail($sformatf("TLAST %0d on stream %0d beat %0d", tlast[s], s, beat), -1, 0, 0, 0,
               tuser0);
        if (tdata[64*s+:64] != expected.words[s][beat])
          fail($sformatf("candidate word, stream %0d beat %0d", s, beat), s, beat,
               expected.words[s][beat], tdata[64*s+:64], tuser0);
      end
      beats_out++;
      beat++;

      if (beat == OutBeats) begin
        if (cycle - current.t0 < latency_min) latency_min = cycle - current.t0;
        if (cycle - current.t0 > latency_max) latency_max = cycle - current.t0;
        if (cycle - current.t0 != latency)
          fail($sformatf("last beat at T0 + %0d", cycle - current.t0), -1, 0, 0, 0, tuser0);
        check_unique();
        cov.sample(current, expected, expected.flags);
        count(expected);
        events_out++;
        current = null;
      end
    endfunction

    // Output events keep the spacing of their T0s, so events sent back to
    // back leave exactly one period apart
    local function void check_spacing(longint cycle);
      longint gap;
      longint sent;
      if (last_out != null) begin
        gap  = cycle - last_out_cycle;
        sent = current.t0 - last_out.t0;
        if (gap != sent)
          fail($sformatf(
               "event %0d started %0d cycles after event %0d, sent %0d cycles apart",
               current.seq,
               gap,
               last_out.seq,
               sent
               ), -1, 0, 0, 0, 0);
        if (sent == EventPeriod) back_to_back++;
        if (gap < out_gap_min) out_gap_min = gap;
        if (gap > out_gap_max) out_gap_max = gap;
      end
      last_out = current;
      last_out_cycle = cycle;
    endfunction

    // Each listed pT must leave exactly once
    local function void check_unique();
      int n;
      foreach (current.unique_pts[i]) begin
        n = 0;
        for (int s = 0; s < NStreams; s++)
        for (int b = 0; b < OutBeats; b++)
        if (observed[s][b][`BRM_OUT_WPT] == 20'(current.unique_pts[i] * 64)) n++;
        if (n != 1)
          fail($sformatf("object with pT %0d left %0d times", current.unique_pts[i], n), -1, 0, 0,
               0, 0);
        unique_checked++;
      end
      if (current.halo_region >= 0) begin
        int sector;
        int band;
        sector = current.halo_region / 3;
        band   = current.halo_region % 3;
        for (int b = 0; b < RegionBeats; b++) begin
          if (observed[sector][RegionBeats*band+b][`BRM_OUT_WPT] >= 20'(1000 * 64) ||
              observed[sector][RegionBeats*band+b] == 64'h0)
            fail($sformatf(
                 "halo test: region %0d beat %0d is %016h",
                 current.halo_region,
                 b,
                 observed[sector][RegionBeats*band+b]
                 ), -1, 0, 0, 0, 0);
        end
      end
    endfunction

    local function void count(brm_result res);
      if (res.flags[`BRM_FLAG_ERROR]) begin
        cnt_flagged++;
        events_flagged++;
      end
      if (res.flags[`BRM_FLAG_OVERRUN]) cnt_overruns++;
      for (int k = 0; k < NLinks; k++) begin
        if (res.link_crc[k]) cnt_link_err[k][0]++;
        if (res.link_framing[k]) cnt_link_err[k][1]++;
        if (res.link_id[k]) cnt_link_err[k][2]++;
      end
      for (int r = 0; r < NRegions; r++)
      for (int t = 0; t < 3; t++) cnt_trunc[r][t] += res.drops[r][t];
    endfunction

    function bit [31:0] counter_value(bit [11:0] addr);
      longint v;
      v = -1;
      if (addr == 12'h800) v = cnt_events;
      else if (addr == 12'h804) v = cnt_flagged;
      else if (addr == 12'h808) v = cnt_overruns;
      else if (addr >= 12'h900 && addr < 12'h900 + 4 * 3 * NLinks)
        v = cnt_link_err[((addr-12'h900)>>2)/3][((addr-12'h900)>>2)%3];
      else if (addr >= 12'hA00 && addr < 12'hA00 + 4 * 3 * NRegions)
        v = cnt_trunc[((addr-12'hA00)>>2)/3][((addr-12'hA00)>>2)%3];
      if (v > 64'hFFFF_FFFF) v = 64'hFFFF_FFFF;
      return 32'(v);
    endfunction
  endclass

endpackage
`default_nettype wire
