`default_nettype none
// Pipeline front unit testbench: load, linker and particle-flow builder
`include "brm_defs.vh"

module tb_pf_front;

  localparam int NumTrk = `BRM_CAP_TRK;
  localparam int NumClu = `BRM_CAP_CLU;
  localparam int NumMu = `BRM_CAP_MU;
  localparam int NumCand = `BRM_N_CAND;
  localparam int ObjW = `BRM_ROBJ_W;
  localparam int CandW = `BRM_CAND_W;
  localparam int CfgW = `BRM_CFG_W;
  localparam int ConeW = `BRM_CONE_W;
  localparam int PtW = `BRM_PT_W;
  localparam int NumRes = `BRM_N_RES;
  localparam int ResW = 14;
  localparam int NumDz = 4;
  localparam int DzW = 10;
  localparam int DzBinStep = 184;
  localparam int DzDefault[NumDz] = '{12, 14, 16, 20};
  localparam int Latency = `BRM_L_LOAD + `BRM_L_LINK + `BRM_L_PF;
  localparam int Period = `BRM_SLOT_PERIOD;
  localparam int NumSlots = 3;
  localparam int PhiPeriod = `BRM_PHI_PERIOD;
  localparam int PhiHalf = `BRM_PHI_HALF;
  localparam int SectorW = `BRM_SECTOR_W;
  localparam int Halo = `BRM_HALO;
  localparam int EtaSplit = `BRM_ETA_SPLIT;
  localparam int NumDut = 2;
  localparam int RandomRegions = 1500;
  localparam int RandomPhase = 150;
  localparam int WatchdogCycles = 200_000;
  localparam int Seed = 27_183;
  localparam int ResetCycles = 3;
  localparam int ResetPoints[8] = '{1, 2, 5, 13, 21, 30, 40, 47};

  localparam int LphiOffset = 600;
  localparam int LphiLow = -(SectorW / 2 + Halo);
  localparam int LphiHigh = SectorW / 2 + Halo - 1;
  localparam int EtaMin = -(1 << (`BRM_ETA_W - 1));
  localparam int EtaMax = (1 << (`BRM_ETA_W - 1)) - 1;
  localparam int EtaHold = EtaSplit + Halo;
  localparam int EtaInner = EtaSplit - Halo;

  // One DUT sits on the phi wrap, the other does not
  localparam int DutSector[NumDut] = '{0, 4};

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic [NumSlots*NumTrk*ObjW-1:0] bank_trk              [NumDut];
  logic [NumSlots*NumClu*ObjW-1:0] bank_clu              [NumDut];
  logic [ NumSlots*NumMu*ObjW-1:0] bank_mu               [NumDut];
  logic [          NumSlots*5-1:0] bank_trk_cnt          [NumDut];
  logic [          NumSlots*5-1:0] bank_clu_cnt          [NumDut];
  logic [          NumSlots*3-1:0] bank_mu_cnt           [NumDut];
  logic                            load_start = 1'b0;
  logic [                     1:0] load_slot = '0;
  logic [          `BRM_CTX_W-1:0] load_ctx = '0;
  logic                            load_epoch = 1'b0;
  logic [           `BRM_Z0_W-1:0] load_zpv = '0;
  logic                            load_zpv_valid = 1'b0;
  logic [                CfgW-1:0] cfg_bank0 = '0;
  logic [                CfgW-1:0] cfg_bank1 = '0;
  logic                            dut_start             [NumDut];
  logic [                     5:0] dut_tok               [NumDut];
  logic [       NumCand*CandW-1:0] dut_cand              [NumDut];

  for (genvar d = 0; d < NumDut; d++) begin : g_dut
    brm_pf_front #(
        .SECTOR(DutSector[d])
    ) u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_bank_trk    (bank_trk[d]),
        .s_bank_clu    (bank_clu[d]),
        .s_bank_mu     (bank_mu[d]),
        .s_bank_trk_cnt(bank_trk_cnt[d]),
        .s_bank_clu_cnt(bank_clu_cnt[d]),
        .s_bank_mu_cnt (bank_mu_cnt[d]),
        .load_start    (load_start),
        .load_slot     (load_slot),
        .load_ctx      (load_ctx),
        .load_epoch    (load_epoch),
        .load_zpv      (load_zpv),
        .load_zpv_valid(load_zpv_valid),
        .cfg_bank0     (cfg_bank0),
        .cfg_bank1     (cfg_bank1),
        .m_start       (dut_start[d]),
        .m_tok         (dut_tok[d]),
        .m_cand        (dut_cand[d])
    );
  end

  logic unit_done = 1'b0;
  logic sectors_done;

  always #5 if (!unit_done) clk = ~clk;

  // Sectors 0 and 5 side by side, once the unit cases are done
  tb_pf_front_sectors u_sectors (
      .start(unit_done),
      .done (sectors_done)
  );

  // A run stops at the first mismatch unless +max_errors=N asks for more.
  // +stop_on_error always stops it there.
  int max_errors = 1;
  int errors = 0;
  bit stop_on_error = 1'b0;
  initial begin
    void'($value$plusargs("max_errors=%d", max_errors));
    stop_on_error = $test$plusargs("stop_on_error");
  end

  function automatic void report_mismatch(string text);
    errors++;
    if (stop_on_error) begin
      $display("MISMATCH %s", text);
      $fatal(1, "stopped at the first mismatch");
    end
    if (errors >= max_errors) $fatal(1, "%s", text);
    $display("%%Error: %s", text);
  endfunction

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // The driver changes rst_n at the same falling edge as the output check, so
  // the check goes by the reset that the unit saw at the last rising edge.
  logic rst_n_sampled = 1'b0;
  always @(posedge clk) rst_n_sampled <= rst_n;

  // Geometry
  function automatic int wrap_phi(int value);
    int v;
    v = (value + PhiHalf) % PhiPeriod;
    if (v < 0) v += PhiPeriod;
    return v - PhiHalf;
  endfunction

  function automatic int obj_eta(logic [ObjW-1:0] obj);
    return int'($signed(obj[`BRM_OBJ_ETA]));
  endfunction

  function automatic int obj_phi(logic [ObjW-1:0] obj);
    return int'($signed(obj[`BRM_OBJ_PHI]));
  endfunction

  function automatic int obj_pt(logic [ObjW-1:0] obj);
    return int'(obj[`BRM_OBJ_PT]);
  endfunction

  function automatic int local_phi(logic [ObjW-1:0] obj, int sector);
    return wrap_phi(obj_phi(obj) - (SectorW * sector - LphiOffset));
  endfunction

  function automatic longint dist2(logic [ObjW-1:0] a, logic [ObjW-1:0] b, int sector);
    longint deta, dphi;
    deta = obj_eta(a) - obj_eta(b);
    dphi = local_phi(a, sector) - local_phi(b, sector);
    return deta * deta + dphi * dphi;
  endfunction

  function automatic bit core_in(int eta, int phi, int sector, int band);
    int q;
    bit band_core;
    q = phi + PhiHalf;
    case (band)
      0: band_core = eta < -EtaSplit;
      1: band_core = eta >= -EtaSplit && eta < EtaSplit;
      default: band_core = eta >= EtaSplit;
    endcase
    return band_core && q >= SectorW * sector && q < SectorW * (sector + 1);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic void band_range(int band, output int low, output int high);
    case (band)
      0: begin
        low  = EtaMin;
        high = -EtaInner - 1;
      end
      1: begin
        low  = -EtaHold;
        high = EtaHold - 1;
      end
      default: begin
        low  = EtaInner;
        high = EtaMax;
      end
    endcase
  endfunction

  // Configuration bank
  class config_bank;
    int link_cone;
    int muon_cone;
    int ep_min;
    int ep_max;
    int res_thr[NumRes];
    int dz_cut[NumDz];

    function logic [CfgW-1:0] pack();
      logic [CfgW-1:0] bank;
      bank = '0;
      bank[`BRM_CFG_LINK_CONE] = ConeW'(link_cone);
      bank[`BRM_CFG_MUON_CONE] = ConeW'(muon_cone);
      bank[`BRM_CFG_EP_MIN] = 8'(ep_min);
      bank[`BRM_CFG_EP_MAX] = 8'(ep_max);
      for (int n = 0; n < NumRes; n++) bank[`BRM_CFG_RES_LSB+ResW*n+:ResW] = ResW'(res_thr[n]);
      for (int n = 0; n < NumDz; n++) bank[`BRM_CFG_DZ_LSB+DzW*n+:DzW] = DzW'(dz_cut[n]);
      return bank;
    endfunction

    function void defaults();
      link_cone = `BRM_DEF_LINK_CONE;
      muon_cone = `BRM_DEF_MUON_CONE;
      ep_min = `BRM_DEF_EP_MIN;
      ep_max = `BRM_DEF_EP_MAX;
      for (int n = 0; n < NumRes; n++) res_thr[n] = 8 + 4 * n;
      for (int n = 0; n < NumDz; n++) dz_cut[n] = DzDefault[n];
    endfunction

    function void randomize_fields();
      link_cone = rand_range(0, 4) == 0 ? rand_range(0, 60_000) : rand_range(100, 3000);
      muon_cone = rand_range(0, 4) == 0 ? rand_range(0, 60_000) : rand_range(500, 8000);
      ep_min = rand_range(0, 40);
      ep_max = rand_range(0, 3) == 0 ? rand_range(0, 255) : rand_range(ep_min, 255);
      for (int n = 0; n < NumRes; n++) res_thr[n] = rand_range(0, 3) == 0 ? rand_range(0, 16383) : rand_range(0, 200);
      for (int n = 0; n < NumDz; n++) dz_cut[n] = rand_range(0, 7) == 0 ? rand_range(0, 1023) : rand_range(0, 40);
    endfunction
  endclass

  config_bank banks[2];
  int residual_kept = 0;
  int residual_dropped = 0;

  // Region case and reference model
  class region_case;
    string name;
    int dut;
    int sector;
    int slot;
    int ctx;
    bit epoch;
    logic [ObjW-1:0] trk[NumTrk];
    logic [ObjW-1:0] clu[NumClu];
    logic [ObjW-1:0] mu[NumMu];
    int trk_cnt;
    int clu_cnt;
    int mu_cnt;
    logic [NumTrk-1:0] mu_linked;
    int clu_link[NumTrk];
    logic [CandW-1:0] exp_cand[NumCand];
    int out_cycle;
    int zpv;
    bit zpv_valid;

    function new(string case_name, int dut_in, int slot_in);
      name = case_name;
      dut = dut_in;
      sector = DutSector[dut_in];
      slot = slot_in;
      ctx = rand_range(0, `BRM_N_CTX - 1);
      epoch = $urandom % 2;
      zpv = rand_range(0, 7) == 0 ? rand_range(-512, 511) : rand_range(-100, 100);
      zpv_valid = rand_range(0, 5) != 0;
      trk_cnt = 0;
      clu_cnt = 0;
      mu_cnt = 0;
      foreach (trk[i]) trk[i] = '0;
      foreach (clu[i]) clu[i] = '0;
      foreach (mu[i]) mu[i] = '0;
    endfunction

    function void link(config_bank cfg);
      mu_linked = '0;
      for (int m = 0; m < mu_cnt; m++) begin
        int best = -1;
        longint best_d2 = 0;
        for (int t = 0; t < trk_cnt; t++) begin
          longint d2 = dist2(mu[m], trk[t], sector);
          if (d2 <= cfg.muon_cone && (best < 0 || d2 < best_d2)) begin
            best = t;
            best_d2 = d2;
          end
        end
        if (best >= 0) mu_linked[best] = 1'b1;
      end
      for (int t = 0; t < NumTrk; t++) begin
        int best = -1;
        longint best_d2 = 0;
        clu_link[t] = -1;
        if (t >= trk_cnt || mu_linked[t]) continue;
        for (int c = 0; c < clu_cnt; c++) begin
          longint d2 = dist2(trk[t], clu[c], sector);
          if (d2 <= cfg.link_cone && (best < 0 || d2 < best_d2)) begin
            best = c;
            best_d2 = d2;
          end
        end
        clu_link[t] = best;
      end
    endfunction

    // Vertex association: eta bin of the track, cut on abs(z0 - z_pv) without wrap
    function bit primary(config_bank cfg, logic [ObjW-1:0] track);
      int eta_abs, bin, dz;
      eta_abs = obj_eta(track) < 0 ? -obj_eta(track) : obj_eta(track);
      bin = eta_abs / DzBinStep;
      if (bin > NumDz - 1) bin = NumDz - 1;
      dz = int'($signed(track[`BRM_OBJ_Z0])) - zpv;
      if (dz < 0) dz = -dz;
      return !zpv_valid || dz <= cfg.dz_cut[bin];
    endfunction

    function void predict();
      config_bank cfg;
      int sum[NumClu];
      int linked[NumClu];
      cfg = banks[epoch];
      link(cfg);
      foreach (exp_cand[i]) exp_cand[i] = '0;
      foreach (sum[c]) begin
        sum[c] = 0;
        linked[c] = 0;
      end

      for (int t = 0; t < trk_cnt; t++) begin
        logic [CandW-1:0] rec;
        int c;
        c = clu_link[t];
        rec = '0;
        rec[`BRM_CAND_VALID] = 1'b1;
        if (mu_linked[t]) rec[`BRM_CAND_TYPE] = `BRM_TYPE_MUON;
        else if (c >= 0 && clu[c][`BRM_OBJ_EM] && cfg.ep_min * obj_pt(
                trk[t]
            ) <= 16 * obj_pt(
                clu[c]
            ) && 16 * obj_pt(
                clu[c]
            ) <= cfg.ep_max * obj_pt(
                trk[t]
            ))
          rec[`BRM_CAND_TYPE] = `BRM_TYPE_ELECTRON;
        else rec[`BRM_CAND_TYPE] = `BRM_TYPE_CHARGED;
        rec[`BRM_CAND_PT] = trk[t][`BRM_OBJ_PT];
        rec[`BRM_CAND_ETA] = trk[t][`BRM_OBJ_ETA];
        rec[`BRM_CAND_PHI] = trk[t][`BRM_OBJ_PHI];
        rec[`BRM_CAND_LPHI] = `BRM_LPHI_W'(local_phi(trk[t], sector));
        rec[`BRM_CAND_CHARGE] = trk[t][`BRM_OBJ_CHARGE];
        rec[`BRM_CAND_Z0] = trk[t][`BRM_OBJ_Z0];
        rec[`BRM_CAND_CORE] = trk[t][`BRM_ROBJ_CORE];
        rec[`BRM_CAND_PRIMARY] = primary(cfg, trk[t]);
        exp_cand[t] = rec;
        if (c >= 0) begin
          sum[c] += obj_pt(trk[t]);
          linked[c]++;
        end
      end

      for (int c = 0; c < clu_cnt; c++) begin
        logic [CandW-1:0] rec;
        int pt;
        pt = obj_pt(clu[c]);
        if (linked[c] > 0) begin
          int n;
          n = sum[c] >> 4;
          if (n > NumRes - 1) n = NumRes - 1;
          pt = (pt - sum[c] > cfg.res_thr[n]) ? pt - sum[c] : -1;
        end
        if (linked[c] > 0) begin
          if (pt < 0) residual_dropped++;
          else residual_kept++;
        end
        if (pt < 0) continue;
        rec = '0;
        rec[`BRM_CAND_VALID] = 1'b1;
        rec[`BRM_CAND_TYPE] = clu[c][`BRM_OBJ_EM] ? `BRM_TYPE_PHOTON : `BRM_TYPE_NEUTRAL;
        rec[`BRM_CAND_PT] = PtW'(pt);
        rec[`BRM_CAND_ETA] = clu[c][`BRM_OBJ_ETA];
        rec[`BRM_CAND_PHI] = clu[c][`BRM_OBJ_PHI];
        rec[`BRM_CAND_LPHI] = `BRM_LPHI_W'(local_phi(clu[c], sector));
        rec[`BRM_CAND_CORE] = clu[c][`BRM_ROBJ_CORE];
        exp_cand[NumTrk+c] = rec;
      end
    endfunction

    function string obj_text(logic [ObjW-1:0] obj);
      return $sformatf(
          "pt %0d eta %0d phi %0d lphi %0d em %0b core %0b",
          obj_pt(
              obj
          ),
          obj_eta(
              obj
          ),
          obj_phi(
              obj
          ),
          local_phi(
              obj, sector
          ),
          obj[`BRM_OBJ_EM],
          obj[`BRM_ROBJ_CORE]
      );
    endfunction

    function string describe();
      config_bank cfg;
      string s;
      cfg = banks[epoch];
      s = $sformatf("case %s sector %0d slot %0d ctx %0d epoch %0d", name, sector, slot, ctx, epoch);
      s = {
        s,
        $sformatf(
            "\n  config link_cone %0d muon_cone %0d ep %0d..%0d res_thr",
            cfg.link_cone,
            cfg.muon_cone,
            cfg.ep_min,
            cfg.ep_max
        )
      };
      foreach (cfg.res_thr[n]) s = {s, $sformatf(" %0d", cfg.res_thr[n])};
      for (int m = 0; m < mu_cnt; m++) s = {s, $sformatf("\n  mu%0d %s", m, obj_text(mu[m]))};
      for (int t = 0; t < trk_cnt; t++)
      s = {s, $sformatf("\n  trk%0d %s  -> mu_linked %0b cluster %0d", t, obj_text(trk[t]), mu_linked[t], clu_link[t])};
      for (int c = 0; c < clu_cnt; c++) s = {s, $sformatf("\n  clu%0d %s", c, obj_text(clu[c]))};
      return s;
    endfunction
  endclass

  function automatic string cand_text(logic [CandW-1:0] rec);
    return $sformatf(
        "valid %0b type %0d pt %0d eta %0d phi %0d lphi %0d charge %0b z0 %0d core %0b",
        rec[`BRM_CAND_VALID],
        rec[`BRM_CAND_TYPE],
        rec[`BRM_CAND_PT],
        $signed(
            rec[`BRM_CAND_ETA]
        ),
        $signed(
            rec[`BRM_CAND_PHI]
        ),
        $signed(
            rec[`BRM_CAND_LPHI]
        ),
        rec[`BRM_CAND_CHARGE],
        $signed(
            rec[`BRM_CAND_Z0]
        ),
        rec[`BRM_CAND_CORE]
    );
  endfunction

  // Unchecked: z0 and primary bit of neutrals, and all of an empty slot but its valid bit
  function automatic logic [CandW-1:0] checked_mask(int index, logic [CandW-1:0] expected);
    logic [CandW-1:0] mask;
    mask = '1;
    if (index >= NumTrk) begin
      mask[`BRM_CAND_Z0] = '0;
      mask[`BRM_CAND_PRIMARY] = 1'b0;
    end
    if (!expected[`BRM_CAND_VALID]) begin
      mask = '0;
      mask[`BRM_CAND_VALID] = 1'b1;
    end
    return mask;
  endfunction

  // Scoreboard, one queue per DUT
  region_case pending[NumDut][$];
  region_case holding[NumDut];
  int hold_left[NumDut];
  int regions_checked = 0;
  int resets = 0;
  int cands_checked = 0;
  int type_count[8];

  function automatic bit compare(int d, region_case rc, string when);
    string err;
    logic [5:0] tok;
    err = "";
    tok = {rc.epoch, 3'(rc.ctx), 2'(rc.slot)};
    if (dut_tok[d] !== tok) err = {err, $sformatf("\n  token expected %02h observed %02h", tok, dut_tok[d])};
    for (int i = 0; i < NumCand; i++) begin
      logic [CandW-1:0] got, mask;
      got  = dut_cand[d][i*CandW+:CandW];
      mask = checked_mask(i, rc.exp_cand[i]);
      if (((got ^ rc.exp_cand[i]) & mask) !== '0)
        err = {
          err,
          $sformatf("\n  cand%0d expected %s\n  cand%0d observed %s", i, cand_text(rc.exp_cand[i]), i, cand_text(got))
        };
    end
    if (err != "")
      report_mismatch($sformatf(
                      "pf_front dut %0d mismatch (%s, cycle %0d)\n%s\nmismatches:%s", d, when, cycle, rc.describe(), err
                      ));
    return err != "";
  endfunction

  always @(negedge clk) begin
    if (!rst_n_sampled) begin
      for (int d = 0; d < NumDut; d++)
      if (dut_start[d] !== 1'b0) $fatal(1, "dut %0d m_start %b in reset in cycle %0d", d, dut_start[d], cycle);
    end else begin
      for (int d = 0; d < NumDut; d++) begin
        if (pending[d].size() > 0 && pending[d][0].out_cycle == cycle) begin
          if (dut_start[d] !== 1'b1)
            $fatal(1, "dut %0d m_start missing in cycle %0d\n%s", d, cycle, pending[d][0].describe());
          holding[d]   = pending[d].pop_front();
          hold_left[d] = Period - 1;
          if (compare(d, holding[d], "first output cycle")) hold_left[d] = 0;
          regions_checked++;
          for (int i = 0; i < NumCand; i++)
          if (holding[d].exp_cand[i][`BRM_CAND_VALID]) begin
            cands_checked++;
            type_count[holding[d].exp_cand[i][`BRM_CAND_TYPE]]++;
          end
        end else begin
          if (dut_start[d] === 1'b1) $fatal(1, "dut %0d unexpected m_start in cycle %0d", d, cycle);
          if (hold_left[d] > 0) begin
            void'(compare(d, holding[d], "output hold window"));
            hold_left[d]--;
          end
        end
      end
    end
  end

  // Bank drive. Entries past the count carry garbage or zero.
  function automatic void scramble_banks();
    for (int d = 0; d < NumDut; d++) begin
      for (int i = 0; i < $bits(bank_trk[d]); i += 32) bank_trk[d][i+:32] = $urandom;
      for (int i = 0; i < $bits(bank_clu[d]); i += 32) bank_clu[d][i+:32] = $urandom;
      for (int i = 0; i < $bits(bank_mu[d]); i += 32) bank_mu[d][i+:32] = $urandom;
      bank_trk_cnt[d] = $bits(bank_trk_cnt[d])'($urandom);
      bank_clu_cnt[d] = $bits(bank_clu_cnt[d])'($urandom);
      bank_mu_cnt[d]  = $bits(bank_mu_cnt[d])'($urandom);
    end
  endfunction

  function automatic void place(region_case rc, bit zero_tail);
    int d, j;
    d = rc.dut;
    j = rc.slot;
    for (int t = 0; t < NumTrk; t++)
    bank_trk[d][(NumTrk*j+t)*ObjW+:ObjW] = (t < rc.trk_cnt || !zero_tail) ? rc.trk[t] : '0;
    for (int c = 0; c < NumClu; c++)
    bank_clu[d][(NumClu*j+c)*ObjW+:ObjW] = (c < rc.clu_cnt || !zero_tail) ? rc.clu[c] : '0;
    for (int m = 0; m < NumMu; m++) bank_mu[d][(NumMu*j+m)*ObjW+:ObjW] = (m < rc.mu_cnt || !zero_tail) ? rc.mu[m] : '0;
    bank_trk_cnt[d][5*j+:5] = 5'(rc.trk_cnt);
    bank_clu_cnt[d][5*j+:5] = 5'(rc.clu_cnt);
    bank_mu_cnt[d][3*j+:3]  = 3'(rc.mu_cnt);
  endfunction

  // Both DUTs load the same slot in the same cycle, each with its own region
  function automatic void drive(region_case rc[NumDut]);
    bit zero_tail;
    zero_tail = $urandom % 2;
    scramble_banks();
    for (int d = 0; d < NumDut; d++) begin
      rc[d].ctx       = rc[0].ctx;
      rc[d].epoch     = rc[0].epoch;
      rc[d].zpv       = rc[0].zpv;
      rc[d].zpv_valid = rc[0].zpv_valid;
      rc[d].predict();
      place(rc[d], zero_tail);
      rc[d].out_cycle = cycle + Latency;
      pending[d].push_back(rc[d]);
    end
    load_start = 1'b1;
    load_slot = 2'(rc[0].slot);
    load_ctx = 3'(rc[0].ctx);
    load_epoch = rc[0].epoch;
    load_zpv = 10'(rc[0].zpv);
    load_zpv_valid = rc[0].zpv_valid;
  endfunction

  // The bank is only valid in the load cycle
  function automatic void end_load();
    load_start = 1'b0;
    load_slot  = 2'($urandom);
    load_ctx   = 3'($urandom);
    load_epoch = $urandom % 2;
    load_zpv   = 10'($urandom);
    load_zpv_valid = $urandom % 2;
    scramble_banks();
  endfunction

  task automatic issue(region_case rc[NumDut], int gap);
    drive(rc);
    @(negedge clk);
    end_load();
    repeat (Period - 2 + gap) @(negedge clk);
  endtask

  task automatic load(region_case rc[NumDut], int gap);
    @(negedge clk);
    issue(rc, gap);
  endtask

  function automatic void random_load(ref region_case rc[NumDut], input string name, input int slot);
    for (int d = 0; d < NumDut; d++) rc[d] = random_case(name, d, slot);
  endfunction

  // Reset lands a number of cycles after the third of three back-to-back
  // loads. What has not come out is lost, and a new load comes in the first
  // cycle after reset.
  task automatic reset_in_traffic(int when);
    region_case rc[NumDut];
    random_load(rc, "before reset", 0);
    load(rc, 0);
    random_load(rc, "before reset", 1);
    load(rc, 0);
    random_load(rc, "lost in reset", 2);
    @(negedge clk);
    drive(rc);
    @(negedge clk);
    end_load();
    repeat (when - 1) @(negedge clk);
    rst_n = 1'b0;
    resets++;

    // The outputs of the cycle in which rst_n falls are still checked, so the
    // model is cleared one cycle later.
    @(negedge clk);
    for (int d = 0; d < NumDut; d++) begin
      pending[d].delete();
      hold_left[d] = 0;
    end
    repeat (ResetCycles - 1) @(negedge clk);
    rst_n = 1'b1;
    random_load(rc, $sformatf("first load after reset %0d cycles from a load", when), 1);
    issue(rc, 0);
    random_load(rc, "second load after reset", 2);
    load(rc, 0);
    drain();
  endtask

  task automatic drain();
    bit busy;
    do begin
      busy = 1'b0;
      for (int d = 0; d < NumDut; d++) busy |= pending[d].size() > 0 || hold_left[d] > 0;
      if (busy) @(negedge clk);
    end while (busy);
    @(negedge clk);
  endtask

  task automatic set_banks(bit random_fields);
    drain();
    for (int e = 0; e < 2; e++) begin
      banks[e] = new();
      if (random_fields) banks[e].randomize_fields();
      else banks[e].defaults();
    end
    if (!random_fields) begin
      banks[1].link_cone = 2000;
      banks[1].muon_cone = 500;
    end
    cfg_bank0 = banks[0].pack();
    cfg_bank1 = banks[1].pack();
  endtask

  // Object generation
  function automatic logic [ObjW-1:0] make_obj(int pt, int eta, int lphi, int sector, int band);
    logic [ObjW-1:0] obj;
    int phi;
    phi = wrap_phi(lphi + SectorW * sector - LphiOffset);
    obj = '0;
    obj[`BRM_OBJ_PT] = PtW'(pt);
    obj[`BRM_OBJ_ETA] = eta[`BRM_ETA_W-1:0];
    obj[`BRM_OBJ_PHI] = phi[`BRM_PHI_W-1:0];
    obj[`BRM_OBJ_Z0] = 10'($urandom);
    obj[`BRM_OBJ_CHARGE] = $urandom % 2;
    obj[`BRM_ROBJ_POS] = 5'($urandom);
    obj[`BRM_ROBJ_LINK] = 5'($urandom);
    obj[`BRM_ROBJ_CORE] = core_in(eta, phi, sector, band);
    return obj;
  endfunction

  function automatic logic [ObjW-1:0] as_cluster(logic [ObjW-1:0] obj, bit em);
    obj[`BRM_OBJ_Z0] = '0;
    obj[`BRM_OBJ_EM] = em;
    obj[`BRM_OBJ_CHARGE] = 1'b0;
    return obj;
  endfunction

  function automatic int rand_pt();
    case ($urandom % 4)
      0: return rand_range(0, 40);
      1: return rand_range(0, 400);
      2: return rand_range(0, 16383);
      default: return rand_range(8, 120);
    endcase
  endfunction

  // Sort each type by descending pT, as the store delivers them
  function automatic void rank(ref logic [ObjW-1:0] list[], input int count);
    for (int i = 1; i < count; i++)
    for (int k = i; k > 0 && obj_pt(list[k]) > obj_pt(list[k-1]); k--) begin
      logic [ObjW-1:0] tmp = list[k];
      list[k]   = list[k-1];
      list[k-1] = tmp;
    end
  endfunction

  // Random object within radius of the region centre, clamped to its band
  function automatic logic [ObjW-1:0] scatter_obj(int sector, int band, int eta_c, int lphi_c,
                                                  int radius, int eta_low, int eta_high);
    return make_obj(
        rand_pt(),
        clamp(
            eta_c + rand_range(-radius, radius), eta_low, eta_high
        ),
        clamp(
            lphi_c + rand_range(-radius, radius), LphiLow, LphiHigh
        ),
        sector,
        band
    );
  endfunction

  function automatic region_case random_case(string name, int dut, int slot);
    region_case rc;
    int eta_low, eta_high, eta_c, lphi_c, radius;
    int unsigned pick;
    logic [ObjW-1:0] list[];
    rc = new(name, dut, slot);
    band_range(slot, eta_low, eta_high);
    eta_c = rand_range(eta_low, eta_high);
    lphi_c = rand_range(LphiLow, LphiHigh);
    radius = ($urandom % 4 == 0) ? 400 : rand_range(5, 80);

    // The count draws go through pick, because Verilator 5.052 evaluates
    // equal $urandom conditions of adjacent statements once
    pick = $urandom;
    rc.trk_cnt = (pick % 3 == 0) ? NumTrk : rand_range(0, NumTrk);
    pick = $urandom;
    rc.clu_cnt = (pick % 3 == 0) ? NumClu : rand_range(0, NumClu);
    rc.mu_cnt = rand_range(0, NumMu);

    list = new[NumTrk];
    foreach (list[i])
    list[i] = scatter_obj(rc.sector, slot, eta_c, lphi_c, radius, eta_low, eta_high);
    foreach (list[i])
    if ($urandom % 2) list[i][`BRM_OBJ_Z0] = 10'(clamp(rc.zpv + rand_range(-45, 45), -512, 511));
    rank(list, rc.trk_cnt);
    foreach (list[i]) rc.trk[i] = list[i];

    list = new[NumClu];
    foreach (list[i])
    list[i] = as_cluster(
        scatter_obj(rc.sector, slot, eta_c, lphi_c, radius, eta_low, eta_high), $urandom % 2
    );
    rank(list, rc.clu_cnt);
    foreach (list[i]) rc.clu[i] = list[i];

    list = new[NumMu];
    foreach (list[i])
    list[i] = scatter_obj(rc.sector, slot, eta_c, lphi_c, radius, eta_low, eta_high);
    rank(list, rc.mu_cnt);
    foreach (list[i]) rc.mu[i] = list[i];

    tune_clusters(rc);
    return rc;
  endfunction

  // Move cluster pT onto the E/p and residual thresholds of the linked tracks.
  // Linking does not depend on pT, so the links stay and only the rank order
  // of the clusters may suffer, which the builder does not use.
  function automatic void tune_clusters(region_case rc);
    config_bank cfg;
    cfg = banks[rc.epoch];
    rc.link(cfg);
    for (int c = 0; c < rc.clu_cnt; c++) begin
      int sum, first, n, pt;
      sum   = 0;
      first = -1;
      for (int t = 0; t < rc.trk_cnt; t++)
      if (rc.clu_link[t] == c) begin
        sum += obj_pt(rc.trk[t]);
        if (first < 0) first = t;
      end
      if (first < 0 || $urandom % 2) continue;
      n = sum >> 4;
      if (n > NumRes - 1) n = NumRes - 1;
      case ($urandom % 3)
        0: pt = sum + cfg.res_thr[n] + rand_range(-1, 1);
        1: pt = (cfg.ep_min * obj_pt(rc.trk[first]) + 15) / 16 + rand_range(-1, 0);
        default: pt = (cfg.ep_max * obj_pt(rc.trk[first])) / 16 + rand_range(0, 1);
      endcase
      rc.clu[c][`BRM_OBJ_PT] = PtW'(clamp(pt, 0, (1 << PtW) - 1));
    end
  endfunction

  // Directed cases
  function automatic region_case empty_case(string name, int dut, int slot);
    region_case rc;
    rc = new(name, dut, slot);
    rc.epoch = 1'b0;
    return rc;
  endfunction

  task automatic directed_cases();
    region_case rc[NumDut];
    int s;
    set_banks(1'b0);

    // Electron window edges with the default E/p (0.5 to 2.0) and one track per cluster
    for (int d = 0; d < NumDut; d++) begin
      s = DutSector[d];
      rc[d] = empty_case("electron window edges", d, 1);
      rc[d].trk[0] = make_obj(100, 0, 0, s, 1);
      rc[d].trk[1] = make_obj(100, 0, 100, s, 1);
      rc[d].trk[2] = make_obj(100, 100, 0, s, 1);
      rc[d].trk[3] = make_obj(100, 100, 100, s, 1);
      rc[d].trk[4] = make_obj(90, -100, -100, s, 1);
      rc[d].trk_cnt = 5;
      rc[d].clu[0] = as_cluster(make_obj(200, 0, 1, s, 1), 1);
      rc[d].clu[1] = as_cluster(make_obj(201, 0, 101, s, 1), 1);
      rc[d].clu[2] = as_cluster(make_obj(50, 101, 0, s, 1), 1);
      rc[d].clu[3] = as_cluster(make_obj(49, 101, 100, s, 1), 1);
      rc[d].clu[4] = as_cluster(make_obj(120, -100, -101, s, 1), 0);
      rc[d].clu_cnt = 5;
    end
    load(rc, 0);

    // Residual at the threshold: sum 40 gives bin 2 (threshold 16)
    for (int d = 0; d < NumDut; d++) begin
      s = DutSector[d];
      rc[d] = empty_case("residual threshold", d, 2);
      rc[d].trk[0] = make_obj(25, 300, 0, s, 2);
      rc[d].trk[1] = make_obj(15, 302, 0, s, 2);
      rc[d].trk[2] = make_obj(40, 500, 50, s, 2);
      rc[d].trk[3] = make_obj(40, 700, -50, s, 2);
      rc[d].trk[4] = make_obj(400, 900, 150, s, 2);
      rc[d].trk_cnt = 5;
      rc[d].clu[0] = as_cluster(make_obj(56, 301, 0, s, 2), 0);
      rc[d].clu[1] = as_cluster(make_obj(57, 500, 51, s, 2), 0);
      rc[d].clu[2] = as_cluster(make_obj(30, 700, -51, s, 2), 0);
      rc[d].clu[3] = as_cluster(make_obj(700, 900, 151, s, 2), 0);
      rc[d].clu[4] = as_cluster(make_obj(0, 900, -150, s, 2), 0);
      rc[d].clu_cnt = 5;
    end
    load(rc, 0);

    // Muon takes the track, whose cluster then keeps its full pT
    for (int d = 0; d < NumDut; d++) begin
      s = DutSector[d];
      rc[d] = empty_case("muon-linked track", d, 0);
      rc[d].trk[0] = make_obj(300, -600, 10, s, 0);
      rc[d].trk[1] = make_obj(200, -640, 10, s, 0);
      rc[d].trk_cnt = 2;
      rc[d].clu[0] = as_cluster(make_obj(250, -600, 12, s, 0), 1);
      rc[d].clu[1] = as_cluster(make_obj(150, -641, 10, s, 0), 0);
      rc[d].clu_cnt = 2;
      rc[d].mu[0] = make_obj(280, -601, 8, s, 0);
      rc[d].mu_cnt = 1;
    end
    load(rc, 0);

    // Halo and phi edges of the region, global phi wraps in sector 0
    for (int d = 0; d < NumDut; d++) begin
      s = DutSector[d];
      rc[d] = empty_case("region edges", d, 1);
      rc[d].trk[0] = make_obj(60, -EtaHold, LphiLow, s, 1);
      rc[d].trk[1] = make_obj(50, EtaHold - 1, LphiHigh, s, 1);
      rc[d].trk[2] = make_obj(40, 0, -LphiOffset + SectorW * (5 - s) + 119, s, 1);
      rc[d].trk_cnt = 3;
      rc[d].clu[0] = as_cluster(make_obj(90, -EtaHold + 3, LphiLow + 4, s, 1), 0);
      rc[d].clu[1] = as_cluster(make_obj(80, EtaHold - 4, LphiHigh - 3, s, 1), 1);
      rc[d].clu_cnt = 2;
    end
    if (DutSector[0] == 0) begin
      rc[0].trk[2]  = make_obj(40, 0, 719 + LphiOffset - PhiPeriod, 0, 1);
      rc[0].clu[2]  = as_cluster(make_obj(35, 1, -720 + LphiOffset, 0, 1), 0);
      rc[0].clu_cnt = 3;
    end
    load(rc, 0);

    // Vertex cut edges: every eta bin edge with dz at the cut on either side and
    // one past it, then differences that would wrap in ten bits
    for (int j = 0; j < 3; j++) begin
      for (int d = 0; d < NumDut; d++) begin
        int edges[7] = '{183, 184, 367, 368, 551, 552, 1023};
        s = DutSector[d];
        rc[d] = empty_case("vertex cut edges", d, (j == 1) ? 0 : 2);
        rc[d].zpv = (j == 0) ? -480 : (j == 1) ? 480 : 511;
        rc[d].zpv_valid = 1'b1;
        if (j < 2) begin
          for (int t = 0; t < 21; t++) begin
            int eta, bin, dz;
            eta = (j == 1) ? -edges[t%7] - ((t % 7 == 6) ? 1 : 0) : edges[t%7];
            bin = (edges[t%7] >= 3 * DzBinStep) ? 3 : edges[t%7] / DzBinStep;
            dz  = DzDefault[bin] + ((t / 7 == 2) ? 1 : 0);
            if (t / 7 == 1) dz = -dz;
            rc[d].trk[t] = make_obj(200 - t, eta, t - 10, s, rc[d].slot);
            rc[d].trk[t][`BRM_OBJ_Z0] = 10'(rc[d].zpv + dz);
          end
          rc[d].trk_cnt = 21;
        end else begin
          int z0_values [4] = '{-500, -512, 497, 496};
          int etas[4] = '{200, 600, 200, 200};
          for (int t = 0; t < 4; t++) begin
            rc[d].trk[t] = make_obj(100 - t, etas[t], 10 * t, s, 2);
            rc[d].trk[t][`BRM_OBJ_Z0] = 10'(z0_values[t]);
          end
          rc[d].trk_cnt = 4;
        end
      end
      load(rc, 0);
    end

    // Vertex word without its valid bit: every track primary
    for (int d = 0; d < NumDut; d++) begin
      rc[d] = random_case("vertex not valid", d, 1);
      rc[d].zpv_valid = 1'b0;
    end
    load(rc, 0);

    // Full region at full rate, all slots
    for (int k = 0; k < 6; k++) begin
      for (int d = 0; d < NumDut; d++) begin
        rc[d] = random_case("full region", d, k % 3);
        rc[d].trk_cnt = NumTrk;
        rc[d].clu_cnt = NumClu;
        rc[d].mu_cnt = NumMu;
        tune_clusters(rc[d]);
      end
      load(rc, 0);
    end
    drain();
  endtask

  initial begin
    region_case rc[NumDut];
    int slot;
    void'($urandom(Seed));
    for (int d = 0; d < NumDut; d++) hold_left[d] = 0;
    scramble_banks();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    directed_cases();
    slot = 0;
    for (int i = 0; i < RandomRegions; i++) begin
      if (i % RandomPhase == 0) set_banks(1'b1);
      for (int d = 0; d < NumDut; d++) begin
        rc[d] = random_case($sformatf("random %0d", i), d, slot);
        if (d > 0) begin
          rc[d].ctx   = rc[0].ctx;
          rc[d].epoch = rc[0].epoch;
          tune_clusters(rc[d]);
        end
      end
      load(rc, ($urandom % 6 == 0) ? rand_range(1, 20) : 0);
      slot = (slot + 1) % NumSlots;
    end
    drain();
    foreach (ResetPoints[i]) reset_in_traffic(ResetPoints[i]);
    repeat (5) @(negedge clk);
    if (errors > 0) $fatal(1, "%0d mismatches", errors);
    unit_done = 1'b1;
    wait (sectors_done);
    $display(
        "TEST PASSED %0d regions, %0d candidates (%0d charged, %0d electron, %0d muon, %0d neutral, %0d photon), %0d residuals kept, %0d dropped, %0d resets",
        regions_checked, cands_checked, type_count[1], type_count[2], type_count[3], type_count[4], type_count[5],
        residual_kept, residual_dropped, resets);
    $finish;
  end

endmodule
`default_nettype wire
