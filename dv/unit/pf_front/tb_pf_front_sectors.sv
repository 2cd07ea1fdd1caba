`default_nettype none
`include "brm_defs.vh"
`timescale 1ns / 1ps

// Pipeline front on sectors 0 and 5 (the phi wrap), directed regions then
// random ones, run after the unit cases of tb_pf_front
module tb_pf_front_sectors (
    input  logic start,
    output logic done
);

  localparam int N_TRK = `BRM_CAP_TRK;
  localparam int N_CLU = `BRM_CAP_CLU;
  localparam int N_MU = `BRM_CAP_MU;
  localparam int N_CAND = `BRM_N_CAND;
  localparam int OBJ_W = `BRM_ROBJ_W;
  localparam int CAND_W = `BRM_CAND_W;
  localparam int CFG_W = `BRM_CFG_W;
  localparam int LATENCY = `BRM_T_WEIGHT - `BRM_T_LOAD;
  localparam int PERIOD = `BRM_SLOT_PERIOD;
  localparam int N_DUT = 2;
  localparam int N_RANDOM = 400;
  localparam int WATCHDOG = 100000;

  // Objects in region terms, phi is derived per sector
  typedef struct {
    int pt;
    int eta;
    int lphi;
    int z0;
    int charge;
    int em;
    int core;
    int wrap;
  } obj_t;

  typedef struct {
    obj_t trk[N_TRK];
    obj_t clu[N_CLU];
    obj_t mu[N_MU];
    int   trk_cnt;
    int   clu_cnt;
    int   mu_cnt;
  } region_t;

  typedef struct {
    logic [CAND_W-1:0] cand[N_CAND];
    logic [5:0]        tok;
    longint            due;
    int                id;
  } expect_t;

  localparam int SECTOR[N_DUT] = '{0, 5};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 if (start) clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // The driver changes rst_n at the same falling edge as the output check, so
  // the check goes by the reset that the units saw at the last rising edge.
  logic rst_n_sampled = 1'b0;
  always @(posedge clk) rst_n_sampled <= rst_n;

  // Stimulus
  logic [3*N_TRK*OBJ_W-1:0] bank_trk[N_DUT];
  logic [3*N_CLU*OBJ_W-1:0] bank_clu[N_DUT];
  logic [3*N_MU*OBJ_W-1:0] bank_mu[N_DUT];
  logic [3*5-1:0] bank_trk_cnt;
  logic [3*5-1:0] bank_clu_cnt;
  logic [3*3-1:0] bank_mu_cnt;
  logic load_start = 1'b0;
  logic [1:0] load_slot = '0;
  logic [2:0] load_ctx = '0;
  logic load_epoch = 1'b0;
  logic [CFG_W-1:0] cfg_bank[2];

  logic dut_start[N_DUT];
  logic [5:0] dut_tok[N_DUT];
  logic [N_CAND*CAND_W-1:0] dut_cand[N_DUT];

  brm_pf_front #(
      .SECTOR(0)
  ) u_dut0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_bank_trk    (bank_trk[0]),
      .s_bank_clu    (bank_clu[0]),
      .s_bank_mu     (bank_mu[0]),
      .s_bank_trk_cnt(bank_trk_cnt),
      .s_bank_clu_cnt(bank_clu_cnt),
      .s_bank_mu_cnt (bank_mu_cnt),
      .load_start    (load_start),
      .load_slot     (load_slot),
      .load_ctx      (load_ctx),
      .load_epoch    (load_epoch),
      .load_zpv      (10'd0),
      .load_zpv_valid(1'b0),
      .cfg_bank0     (cfg_bank[0]),
      .cfg_bank1     (cfg_bank[1]),
      .m_start       (dut_start[0]),
      .m_tok         (dut_tok[0]),
      .m_cand        (dut_cand[0])
  );

  brm_pf_front #(
      .SECTOR(5)
  ) u_dut5 (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_bank_trk    (bank_trk[1]),
      .s_bank_clu    (bank_clu[1]),
      .s_bank_mu     (bank_mu[1]),
      .s_bank_trk_cnt(bank_trk_cnt),
      .s_bank_clu_cnt(bank_clu_cnt),
      .s_bank_mu_cnt (bank_mu_cnt),
      .load_start    (load_start),
      .load_slot     (load_slot),
      .load_ctx      (load_ctx),
      .load_epoch    (load_epoch),
      .load_zpv      (10'd0),
      .load_zpv_valid(1'b0),
      .cfg_bank0     (cfg_bank[0]),
      .cfg_bank1     (cfg_bank[1]),
      .m_start       (dut_start[1]),
      .m_tok         (dut_tok[1]),
      .m_cand        (dut_cand[1])
  );

  // Geometry
  function automatic int fold(int value);
    while (value >= `BRM_PHI_HALF) value -= `BRM_PHI_PERIOD;
    while (value < -`BRM_PHI_HALF) value += `BRM_PHI_PERIOD;
    return value;
  endfunction

  function automatic int region_offset(int sector);
    return 240 * sector - 600;
  endfunction

  function automatic int sext(logic [31:0] value, int width);
    return int'(value << (32 - width)) >>> (32 - width);
  endfunction

  // Object word, with phi outside -720..719 when asked and when it fits
  function automatic logic [OBJ_W-1:0] encode(obj_t o, int sector, int is_clu);
    logic [OBJ_W-1:0] word = '0;
    int phi = fold(o.lphi + region_offset(sector));
    if (o.wrap != 0) begin
      if (phi + 1440 <= 1023) phi += 1440;
      else if (phi - 1440 >= -1024) phi -= 1440;
    end
    word[`BRM_OBJ_PT]  = o.pt[13:0];
    word[`BRM_OBJ_ETA] = o.eta[10:0];
    word[`BRM_OBJ_PHI] = phi[10:0];
    if (is_clu != 0) word[`BRM_OBJ_EM] = o.em[0];
    else begin
      word[`BRM_OBJ_Z0] = o.z0[9:0];
      word[`BRM_OBJ_CHARGE] = o.charge[0];
    end
    word[`BRM_ROBJ_POS]  = 5'($urandom_range(0, 19));
    word[`BRM_ROBJ_LINK] = 5'($urandom_range(0, 19));
    word[`BRM_ROBJ_CORE] = o.core[0];
    return word;
  endfunction

  // What the model saw, for the summary line
  int seen_mu_link = 0;
  int seen_clu_link = 0;
  int seen_tie = 0;
  int seen_electron = 0;
  int seen_resid_kept = 0;
  int seen_resid_dropped = 0;

  // Reference model, working on the object words
  typedef struct {
    int valid;
    int pt;
    int eta;
    int phi;
    int lphi;
    int z0;
    int charge;
    int em;
    int core;
  } dec_t;

  function automatic dec_t decode(logic [OBJ_W-1:0] word, int sector, int valid);
    dec_t d;
    d.valid = valid;
    d.pt = int'(word[`BRM_OBJ_PT]);
    d.eta = sext(32'(word[`BRM_OBJ_ETA]), 11);
    d.phi = fold(sext(32'(word[`BRM_OBJ_PHI]), 11));
    d.lphi = fold(d.phi - region_offset(sector));
    d.z0 = int'(word[`BRM_OBJ_Z0]);
    d.charge = int'(word[`BRM_OBJ_CHARGE]);
    d.em = int'(word[`BRM_OBJ_EM]);
    d.core = int'(word[`BRM_ROBJ_CORE]);
    return d;
  endfunction

  function automatic int dist2(dec_t a, dec_t b);
    return (a.eta - b.eta) * (a.eta - b.eta) + (a.lphi - b.lphi) * (a.lphi - b.lphi);
  endfunction

  function automatic void model(
      input logic [N_TRK*OBJ_W-1:0] trk_words, input logic [N_CLU*OBJ_W-1:0] clu_words,
      input logic [N_MU*OBJ_W-1:0] mu_words, input int trk_cnt, input int clu_cnt, input int mu_cnt,
      input int sector, input logic [CFG_W-1:0] cfg, output logic [CAND_W-1:0] cand[N_CAND]);
    dec_t trk[N_TRK];
    dec_t clu[N_CLU];
    dec_t mu[N_MU];
    int mu_linked[N_TRK];
    int link[N_TRK];
    int sum[N_CLU];
    int nlinked[N_CLU];
    int link_cone = int'(cfg[`BRM_CFG_LINK_CONE]);
    int muon_cone = int'(cfg[`BRM_CFG_MUON_CONE]);
    int ep_min = int'(cfg[`BRM_CFG_EP_MIN]);
    int ep_max = int'(cfg[`BRM_CFG_EP_MAX]);

    for (int t = 0; t < N_TRK; t++)
    trk[t] = decode(trk_words[t*OBJ_W+:OBJ_W], sector, int'(t < trk_cnt));
    for (int c = 0; c < N_CLU; c++)
    clu[c] = decode(clu_words[c*OBJ_W+:OBJ_W], sector, int'(c < clu_cnt));
    for (int m = 0; m < N_MU; m++)
    mu[m] = decode(mu_words[m*OBJ_W+:OBJ_W], sector, int'(m < mu_cnt));

    for (int t = 0; t < N_TRK; t++) begin
      mu_linked[t] = 0;
      link[t] = -1;
    end
    for (int m = 0; m < N_MU; m++) begin
      int best = -1;
      int best_d2 = 0;
      if (mu[m].valid == 0) continue;
      for (int t = 0; t < N_TRK; t++) begin
        int d2 = dist2(mu[m], trk[t]);
        if (trk[t].valid != 0 && d2 <= muon_cone && best >= 0 && d2 == best_d2) seen_tie++;
        if (trk[t].valid != 0 && d2 <= muon_cone && (best < 0 || d2 < best_d2)) begin
          best = t;
          best_d2 = d2;
        end
      end
      if (best >= 0) begin
        mu_linked[best] = 1;
        seen_mu_link++;
      end
    end
    for (int t = 0; t < N_TRK; t++) begin
      int best_d2 = 0;
      if (trk[t].valid == 0 || mu_linked[t] != 0) continue;
      for (int c = 0; c < N_CLU; c++) begin
        int d2 = dist2(trk[t], clu[c]);
        if (clu[c].valid != 0 && d2 <= link_cone && link[t] >= 0 && d2 == best_d2) seen_tie++;
        if (clu[c].valid != 0 && d2 <= link_cone && (link[t] < 0 || d2 < best_d2)) begin
          link[t] = c;
          best_d2 = d2;
        end
      end
    end

    for (int c = 0; c < N_CLU; c++) begin
      sum[c] = 0;
      nlinked[c] = 0;
    end
    for (int t = 0; t < N_TRK; t++) begin
      if (link[t] >= 0) begin
        sum[link[t]] += trk[t].pt;
        seen_clu_link++;
        nlinked[link[t]]++;
      end
    end

    for (int t = 0; t < N_TRK; t++) begin
      logic [CAND_W-1:0] rec = '0;
      if (trk[t].valid != 0) begin
        int kind = `BRM_TYPE_CHARGED;
        if (mu_linked[t] != 0) kind = `BRM_TYPE_MUON;
        else if (link[t] >= 0 && clu[link[t]].em != 0 && ep_min * trk[t].pt <= 16 * clu[link[t]].pt &&
                 16 * clu[link[t]].pt <= ep_max * trk[t].pt)
        begin
          kind = `BRM_TYPE_ELECTRON;
          seen_electron++;
        end
        rec[`BRM_CAND_VALID] = 1'b1;
        rec[`BRM_CAND_TYPE] = kind[2:0];
        rec[`BRM_CAND_PT] = trk[t].pt[13:0];
        rec[`BRM_CAND_ETA] = trk[t].eta[10:0];
        rec[`BRM_CAND_PHI] = trk[t].phi[10:0];
        rec[`BRM_CAND_LPHI] = trk[t].lphi[9:0];
        rec[`BRM_CAND_CHARGE] = trk[t].charge[0];
        rec[`BRM_CAND_Z0] = trk[t].z0[9:0];
        rec[`BRM_CAND_CORE] = trk[t].core[0];
        rec[`BRM_CAND_PRIMARY] = 1'b1;
      end
      cand[t] = rec;
    end

    for (int c = 0; c < N_CLU; c++) begin
      logic [CAND_W-1:0] rec = '0;
      int pt = -1;
      if (clu[c].valid != 0) begin
        if (nlinked[c] == 0) pt = clu[c].pt;
        else begin
          int bin = sum[c] >> 4;
          int thr;
          if (bin > 15) bin = 15;
          thr = int'(cfg[`BRM_CFG_RES_LSB+14*bin+:14]);
          if (clu[c].pt - sum[c] > thr) begin
            pt = clu[c].pt - sum[c];
            seen_resid_kept++;
          end else begin
            seen_resid_dropped++;
          end
        end
      end
      if (pt >= 0) begin
        rec[`BRM_CAND_VALID] = 1'b1;
        rec[`BRM_CAND_TYPE] = clu[c].em != 0 ? `BRM_TYPE_PHOTON : `BRM_TYPE_NEUTRAL;
        rec[`BRM_CAND_PT] = pt[13:0];
        rec[`BRM_CAND_ETA] = clu[c].eta[10:0];
        rec[`BRM_CAND_PHI] = clu[c].phi[10:0];
        rec[`BRM_CAND_LPHI] = clu[c].lphi[9:0];
        rec[`BRM_CAND_CORE] = clu[c].core[0];
      end
      cand[N_TRK+c] = rec;
    end
  endfunction

  // Region builders
  function automatic obj_t make_object(int pt, int eta, int lphi, int em = 0);
    obj_t o;
    o.pt = pt;
    o.eta = eta;
    o.lphi = lphi;
    o.z0 = int'($urandom_range(0, 1023));
    o.charge = int'($urandom_range(0, 1));
    o.em = em;
    o.core = int'($urandom_range(0, 1));
    o.wrap = 0;
    return o;
  endfunction

  function automatic region_t empty_region();
    region_t r;
    for (int t = 0; t < N_TRK; t++) r.trk[t] = make_object(0, 0, 0);
    for (int c = 0; c < N_CLU; c++) r.clu[c] = make_object(0, 0, 0);
    for (int m = 0; m < N_MU; m++) r.mu[m] = make_object(0, 0, 0);
    r.trk_cnt = 0;
    r.clu_cnt = 0;
    r.mu_cnt  = 0;
    return r;
  endfunction

  // Cone boundary under the default cone of 529, residual above threshold
  function automatic region_t directed_cone();
    region_t r = empty_region();
    r.trk[0]  = make_object(40, 0, 0);
    r.clu[0]  = make_object(100, 23, 0);
    r.trk[1]  = make_object(30, -100, -50);
    r.clu[1]  = make_object(50, -123, -49);
    r.trk_cnt = 2;
    r.clu_cnt = 2;
    return r;
  endfunction

  // Ties, muon-linked track, electron window edges, residual at and above
  // threshold, and live-looking data past the counts
  function automatic region_t directed_links();
    region_t r = empty_region();
    r.trk[0]  = make_object(80, 0, 0);
    r.clu[0]  = make_object(108, 10, 0);
    r.clu[1]  = make_object(20, -10, 0);
    r.mu[0]   = make_object(50, 200, 100);
    r.trk[1]  = make_object(60, 210, 100);
    r.trk[2]  = make_object(70, 190, 100);
    r.clu[2]  = make_object(90, 205, 100);
    r.trk[3]  = make_object(40, -300, -100);
    r.clu[3]  = make_object(40, -300, -98, 1);
    r.trk[4]  = make_object(100, 300, -150);
    r.clu[4]  = make_object(50, 300, -150, 1);
    r.trk[5]  = make_object(100, -200, 150);
    r.clu[5]  = make_object(49, -200, 150, 1);
    r.trk[6]  = make_object(300, 0, -150);
    r.clu[6]  = make_object(369, 0, -150);
    r.mu[1]   = make_object(20, -900, 170);
    r.trk[7]  = make_object(500, -10, 1);
    r.clu[7]  = make_object(400, 100, 100);
    r.mu[2]   = make_object(30, 100, 100);
    r.trk_cnt = 7;
    r.clu_cnt = 7;
    r.mu_cnt  = 2;
    return r;
  endfunction

  // Phi given outside -720..719, and a full region on one spot
  function automatic region_t directed_full();
    region_t r = empty_region();
    for (int t = 0; t < N_TRK; t++) begin
      r.trk[t] = make_object(100 + t, 5, 5);
      r.trk[t].wrap = t % 2;
    end
    for (int c = 0; c < N_CLU; c++) begin
      r.clu[c] = make_object(4000, 5, 5, c % 2);
      r.clu[c].wrap = 1;
    end
    for (int m = 0; m < N_MU; m++) r.mu[m] = make_object(10, 5, 5);
    r.trk_cnt = N_TRK;
    r.clu_cnt = N_CLU;
    r.mu_cnt  = N_MU;
    return r;
  endfunction

  function automatic obj_t random_obj(int centre_eta[4], int centre_lphi[4], int em);
    obj_t o;
    int k = int'($urandom_range(0, 3));
    int spread = ($urandom_range(0, 3) == 0) ? 60 : 25;
    int pt = ($urandom_range(
        0, 9
    ) == 0) ? int'($urandom_range(
        0, 16383
    )) : int'($urandom_range(
        0, 600
    ));
    int eta = centre_eta[k] + int'($urandom_range(0, 2 * spread)) - spread;
    int lphi = centre_lphi[k] + int'($urandom_range(0, 2 * spread)) - spread;
    if (lphi > 177) lphi = 177;
    if (lphi < -177) lphi = -177;
    o = make_object(pt, eta, lphi, em);
    o.wrap = ($urandom_range(0, 7) == 0) ? 1 : 0;
    return o;
  endfunction

  function automatic region_t random_region();
    region_t r;
    int centre_eta[4];
    int centre_lphi[4];
    for (int k = 0; k < 4; k++) begin
      centre_eta[k]  = int'($urandom_range(0, 600)) - 300;
      centre_lphi[k] = int'($urandom_range(0, 300)) - 150;
    end
    for (int t = 0; t < N_TRK; t++) r.trk[t] = random_obj(centre_eta, centre_lphi, 0);
    for (int c = 0; c < N_CLU; c++) begin
      r.clu[c] = random_obj(centre_eta, centre_lphi, int'($urandom_range(0, 1)));
      // Exact copies of an earlier position make ties
      if (c > 0 && $urandom_range(0, 3) == 0) begin
        int source = int'($urandom_range(0, c - 1));
        r.clu[c].eta  = r.clu[source].eta;
        r.clu[c].lphi = r.clu[source].lphi;
      end

      // Some clusters near the electron window of a track
      if ($urandom_range(0, 3) == 0) r.clu[c].pt = (r.trk[c].pt * int'($urandom_range(8, 32))) / 16;
    end
    for (int m = 0; m < N_MU; m++) begin
      r.mu[m] = random_obj(centre_eta, centre_lphi, 0);
      if ($urandom_range(0, 1) == 0) begin
        int source = int'($urandom_range(0, N_TRK - 1));
        r.mu[m].eta  = r.trk[source].eta + int'($urandom_range(0, 4)) - 2;
        r.mu[m].lphi = r.trk[source].lphi;
      end
    end
    r.trk_cnt = ($urandom_range(0, 2) == 0) ? int'($urandom_range(0, N_TRK)) : N_TRK;
    r.clu_cnt = ($urandom_range(0, 2) == 0) ? int'($urandom_range(0, N_CLU)) : N_CLU;
    r.mu_cnt  = int'($urandom_range(0, N_MU));
    return r;
  endfunction

  function automatic logic [CFG_W-1:0] default_cfg();
    logic [CFG_W-1:0] cfg = '0;
    cfg[`BRM_CFG_LINK_CONE] = `BRM_DEF_LINK_CONE;
    cfg[`BRM_CFG_MUON_CONE] = `BRM_DEF_MUON_CONE;
    cfg[`BRM_CFG_EP_MIN] = `BRM_DEF_EP_MIN;
    cfg[`BRM_CFG_EP_MAX] = `BRM_DEF_EP_MAX;
    for (int n = 0; n < `BRM_N_RES; n++) cfg[`BRM_CFG_RES_LSB+14*n+:14] = 14'(8 + 4 * n);
    return cfg;
  endfunction

  function automatic logic [CFG_W-1:0] random_cfg();
    logic [CFG_W-1:0] cfg = '0;
    cfg[`BRM_CFG_LINK_CONE] = 20'($urandom_range(100, 4000));
    cfg[`BRM_CFG_MUON_CONE] =
        20'($urandom_range(0, 3) == 0 ? 20'hFFFFF : $urandom_range(200, 6000));
    cfg[`BRM_CFG_EP_MIN] = 8'($urandom_range(0, 20));
    cfg[`BRM_CFG_EP_MAX] = 8'($urandom_range(12, 255));
    for (int n = 0; n < `BRM_N_RES; n++)
    cfg[`BRM_CFG_RES_LSB+14*n+:14] = 14'($urandom_range(0, 300));
    return cfg;
  endfunction

  // Scoreboard
  expect_t expected[N_DUT][$];
  int checked = 0;
  int regions = 0;

  task automatic load_region(region_t r, int slot, int ctx, int epoch);
    for (int d = 0; d < N_DUT; d++) begin
      logic [N_TRK*OBJ_W-1:0] trk_words;
      logic [N_CLU*OBJ_W-1:0] clu_words;
      logic [N_MU*OBJ_W-1:0] mu_words;
      expect_t e;
      for (int t = 0; t < N_TRK; t++) trk_words[t*OBJ_W+:OBJ_W] = encode(r.trk[t], SECTOR[d], 0);
      for (int c = 0; c < N_CLU; c++) clu_words[c*OBJ_W+:OBJ_W] = encode(r.clu[c], SECTOR[d], 1);
      for (int m = 0; m < N_MU; m++) mu_words[m*OBJ_W+:OBJ_W] = encode(r.mu[m], SECTOR[d], 0);
      bank_trk[d][slot*N_TRK*OBJ_W+:N_TRK*OBJ_W] = trk_words;
      bank_clu[d][slot*N_CLU*OBJ_W+:N_CLU*OBJ_W] = clu_words;
      bank_mu[d][slot*N_MU*OBJ_W+:N_MU*OBJ_W] = mu_words;
      model(trk_words, clu_words, mu_words, r.trk_cnt, r.clu_cnt, r.mu_cnt, SECTOR[d],
            cfg_bank[epoch], e.cand);
      e.tok = {epoch[0], ctx[2:0], slot[1:0]};
      e.due = cycle + LATENCY;
      e.id  = regions;
      expected[d].push_back(e);
    end
    bank_trk_cnt[slot*5+:5] = 5'(r.trk_cnt);
    bank_clu_cnt[slot*5+:5] = 5'(r.clu_cnt);
    bank_mu_cnt[slot*3+:3] = 3'(r.mu_cnt);
    load_start = 1'b1;
    load_slot = 2'(slot);
    load_ctx = 3'(ctx);
    load_epoch = epoch[0];
    regions++;
    @(negedge clk);
    load_start = 1'b0;

    // The regionizer shows zeros once a bank is popped
    for (int d = 0; d < N_DUT; d++) begin
      bank_trk[d][slot*N_TRK*OBJ_W+:N_TRK*OBJ_W] = '0;
      bank_clu[d][slot*N_CLU*OBJ_W+:N_CLU*OBJ_W] = '0;
      bank_mu[d][slot*N_MU*OBJ_W+:N_MU*OBJ_W] = '0;
    end
    repeat (PERIOD - 1) @(negedge clk);
  endtask

  function automatic string cand_str(logic [CAND_W-1:0] rec);
    return $sformatf(
        "v%0d type %0d pt %0d eta %0d phi %0d lphi %0d q %0d z0 %0d core %0d prim %0d",
        rec[`BRM_CAND_VALID],
        rec[`BRM_CAND_TYPE],
        rec[`BRM_CAND_PT],
        sext(
            32'(rec[`BRM_CAND_ETA]), 11
        ),
        sext(
            32'(rec[`BRM_CAND_PHI]), 11
        ),
        sext(
            32'(rec[`BRM_CAND_LPHI]), 10
        ),
        rec[`BRM_CAND_CHARGE],
        rec[`BRM_CAND_Z0],
        rec[`BRM_CAND_CORE],
        rec[`BRM_CAND_PRIMARY]
    );
  endfunction

  always @(negedge clk) begin
    if (!rst_n_sampled) begin
      for (int d = 0; d < N_DUT; d++)
      if (dut_start[d] !== 1'b0)
        $fatal(1, "sector %0d: output start %b in reset at cycle %0d", SECTOR[d], dut_start[d], cycle);
    end else begin
      for (int d = 0; d < N_DUT; d++) begin
        if (dut_start[d]) begin
          expect_t e;
          if (expected[d].size() == 0)
            $fatal(1, "sector %0d: output start with no region loaded", SECTOR[d]);
          e = expected[d].pop_front();
          if (cycle != e.due)
            $fatal(
                1,
                "sector %0d region %0d: output start at cycle %0d, expected %0d",
                SECTOR[d],
                e.id,
                cycle,
                e.due
            );
          if (dut_tok[d] !== e.tok)
            $fatal(
                1,
                "sector %0d region %0d: token %h, expected %h",
                SECTOR[d],
                e.id,
                dut_tok[d],
                e.tok
            );
          for (int i = 0; i < N_CAND; i++) begin
            logic [CAND_W-1:0] got;
            got = dut_cand[d][i*CAND_W+:CAND_W];
            if (got !== e.cand[i])
              $fatal(
                  1,
                  "sector %0d region %0d candidate %0d:\n  expected %s\n  observed %s",
                  SECTOR[d],
                  e.id,
                  i,
                  cand_str(
                      e.cand[i]
                  ),
                  cand_str(
                      got
                  )
              );
          end
          checked++;
        end
      end
    end
  end

  // Directed expectations worked by hand, checked against the model too
  task automatic check_hand(region_t r, int index, int kind, int pt);
    logic [N_TRK*OBJ_W-1:0] trk_words;
    logic [N_CLU*OBJ_W-1:0] clu_words;
    logic [N_MU*OBJ_W-1:0] mu_words;
    logic [CAND_W-1:0] cand[N_CAND];
    for (int t = 0; t < N_TRK; t++) trk_words[t*OBJ_W+:OBJ_W] = encode(r.trk[t], 0, 0);
    for (int c = 0; c < N_CLU; c++) clu_words[c*OBJ_W+:OBJ_W] = encode(r.clu[c], 0, 1);
    for (int m = 0; m < N_MU; m++) mu_words[m*OBJ_W+:OBJ_W] = encode(r.mu[m], 0, 0);
    model(trk_words, clu_words, mu_words, r.trk_cnt, r.clu_cnt, r.mu_cnt, 0, default_cfg(), cand);
    if (kind == 0) begin
      if (cand[index] != '0)
        $fatal(1, "hand case: candidate %0d should be empty: %s", index, cand_str(cand[index]));
    end else if (int'(cand[index][`BRM_CAND_TYPE]) != kind || int'(cand[index][`BRM_CAND_PT]) != pt) begin
      $fatal(1, "hand case: candidate %0d expected type %0d pt %0d, model %s", index, kind, pt,
             cand_str(cand[index]));
    end
  endtask

  initial begin
    region_t cone_case;
    region_t link_case;
    region_t full_case;
    done = 1'b0;
    wait (start);
    void'($urandom(32'd20261));
    bank_trk = '{default: '0};
    bank_clu = '{default: '0};
    bank_mu = '{default: '0};
    bank_trk_cnt = '0;
    bank_clu_cnt = '0;
    bank_mu_cnt = '0;
    cfg_bank[0] = default_cfg();
    cfg_bank[1] = random_cfg();

    cone_case = directed_cone();
    link_case = directed_links();
    full_case = directed_full();
    check_hand(cone_case, 0, `BRM_TYPE_CHARGED, 40);
    check_hand(cone_case, 1, `BRM_TYPE_CHARGED, 30);
    check_hand(cone_case, N_TRK + 0, `BRM_TYPE_NEUTRAL, 60);
    check_hand(cone_case, N_TRK + 1, `BRM_TYPE_NEUTRAL, 50);
    check_hand(link_case, 0, `BRM_TYPE_CHARGED, 80);
    check_hand(link_case, 1, `BRM_TYPE_MUON, 60);
    check_hand(link_case, 2, `BRM_TYPE_CHARGED, 70);
    check_hand(link_case, 3, `BRM_TYPE_ELECTRON, 40);
    check_hand(link_case, 4, `BRM_TYPE_ELECTRON, 100);
    check_hand(link_case, 5, `BRM_TYPE_CHARGED, 100);
    check_hand(link_case, 6, `BRM_TYPE_CHARGED, 300);
    check_hand(link_case, 7, 0, 0);
    check_hand(link_case, N_TRK + 0, 0, 0);
    check_hand(link_case, N_TRK + 1, `BRM_TYPE_NEUTRAL, 20);
    check_hand(link_case, N_TRK + 2, 0, 0);
    check_hand(link_case, N_TRK + 3, 0, 0);
    check_hand(link_case, N_TRK + 4, 0, 0);
    check_hand(link_case, N_TRK + 5, 0, 0);
    check_hand(link_case, N_TRK + 6, `BRM_TYPE_NEUTRAL, 69);
    check_hand(link_case, N_TRK + 7, 0, 0);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Directed regions on both epochs and all slots
    for (int k = 0; k < 6; k++) begin
      region_t r;
      r = (k % 3 == 0) ? cone_case : ((k % 3 == 1) ? link_case : full_case);
      load_region(r, (regions % 3), (regions / 3) % 8, (k < 3) ? 0 : 1);
    end

    // Random regions
    for (int k = 0; k < N_RANDOM; k++) begin
      int epoch;
      epoch = int'($urandom_range(0, 1));
      load_region(random_region(), regions % 3, (regions / 3) % 8, epoch);
    end

    repeat (LATENCY + 5) @(negedge clk);
    if (checked != N_DUT * regions)
      $fatal(1, "checked %0d regions, expected %0d", checked, N_DUT * regions);
    $display(
        "sectors passed %0d regions on %0d sectors, %0d muon links, %0d cluster links, %0d ties, %0d electrons, %0d residuals kept, %0d dropped",
        regions, N_DUT, seen_mu_link, seen_clu_link, seen_tie, seen_electron, seen_resid_kept,
        seen_resid_dropped);
    done = 1'b1;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
`default_nettype wire
