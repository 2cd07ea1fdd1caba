`default_nettype none
// Linker unit testbench
`include "brm_defs.vh"

module tb_linker;

  localparam int NumTrk = `BRM_CAP_TRK;
  localparam int NumClu = `BRM_CAP_CLU;
  localparam int NumMu = `BRM_CAP_MU;
  localparam int ObjW = `BRM_ROBJ_W;
  localparam int CfgW = `BRM_CFG_W;
  localparam int ConeW = `BRM_CONE_W;
  localparam int Latency = `BRM_L_LINK;
  localparam int Period = `BRM_SLOT_PERIOD;
  localparam int PhiPeriod = `BRM_PHI_PERIOD;
  localparam int PhiHalf = `BRM_PHI_HALF;
  localparam int SectorW = `BRM_SECTOR_W;
  localparam int Halo = `BRM_HALO;
  localparam int EtaSplit = `BRM_ETA_SPLIT;

  // Region token is {epoch, ctx[2:0], slot[1:0]}
  localparam int EpochBit = 5;
  localparam int RandomRegions = 2400;
  localparam int RandomPhase = 200;
  localparam int WatchdogCycles = 200_000;
  localparam int Seed = 31_337;
  localparam int ResetCycles = 3;
  localparam int ResetPoints[8] = '{1, 2, 3, 6, 12, 19, 20, 22};

  // Region-local phi offset is 240k - 600, the held lphi range follows from the halo
  localparam int LphiOffset = 600;
  localparam int LphiLow = -(SectorW / 2 + Halo);
  localparam int LphiHigh = SectorW / 2 + Halo - 1;
  localparam int EtaMin = -(1 << (`BRM_ETA_W - 1));
  localparam int EtaMax = (1 << (`BRM_ETA_W - 1)) - 1;
  localparam int EtaHold = EtaSplit + Halo;
  localparam int EtaInner = EtaSplit - Halo;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   in_start = 1'b0;
  logic [            5:0] in_tok = '0;
  logic [NumTrk*ObjW-1:0] s_trk = '0;
  logic [NumClu*ObjW-1:0] s_clu = '0;
  logic [ NumMu*ObjW-1:0] s_mu = '0;
  logic [     NumTrk-1:0] s_trk_valid = '0;
  logic [     NumClu-1:0] s_clu_valid = '0;
  logic [      NumMu-1:0] s_mu_valid = '0;
  logic [     NumTrk-1:0] s_trk_primary = '0;
  logic [       CfgW-1:0] cfg_bank0 = '0;
  logic [       CfgW-1:0] cfg_bank1 = '0;
  logic                   out_start;
  logic [            5:0] out_tok;
  logic [NumTrk*ObjW-1:0] m_trk;
  logic [NumClu*ObjW-1:0] m_clu;
  logic [     NumTrk-1:0] m_trk_valid;
  logic [     NumClu-1:0] m_clu_valid;
  logic [     NumTrk-1:0] m_trk_primary;
  logic [     NumTrk-1:0] m_trk_mu_linked;
  logic [     NumTrk-1:0] m_trk_clu_linked;
  logic [   NumTrk*4-1:0] m_trk_clu_index;

  brm_linker u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_start        (in_start),
      .in_tok          (in_tok),
      .s_trk           (s_trk),
      .s_clu           (s_clu),
      .s_mu            (s_mu),
      .s_trk_valid     (s_trk_valid),
      .s_clu_valid     (s_clu_valid),
      .s_mu_valid      (s_mu_valid),
      .s_trk_primary   (s_trk_primary),
      .cfg_bank0       (cfg_bank0),
      .cfg_bank1       (cfg_bank1),
      .out_start       (out_start),
      .out_tok         (out_tok),
      .m_trk           (m_trk),
      .m_clu           (m_clu),
      .m_trk_valid     (m_trk_valid),
      .m_clu_valid     (m_clu_valid),
      .m_trk_primary   (m_trk_primary),
      .m_trk_mu_linked (m_trk_mu_linked),
      .m_trk_clu_linked(m_trk_clu_linked),
      .m_trk_clu_index (m_trk_clu_index)
  );

  always #5 clk = ~clk;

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

  // Geometry helpers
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

  function automatic int local_phi(logic [ObjW-1:0] obj, int sector);
    return wrap_phi(obj_phi(obj) - (SectorW * sector - LphiOffset));
  endfunction

  function automatic longint dist2(logic [ObjW-1:0] a, logic [ObjW-1:0] b, int sector);
    longint deta, dphi;
    deta = obj_eta(a) - obj_eta(b);
    dphi = local_phi(a, sector) - local_phi(b, sector);
    return deta * deta + dphi * dphi;
  endfunction

  // Corner counts: pairs exactly on a cone, and winners with an equal rival
  int boundary_pairs = 0;
  int tied_wins = 0;

  // Region case and reference model
  class region_case;
    string name;
    int sector;
    int band;
    logic [5:0] tok;
    logic [ObjW-1:0] trk[NumTrk];
    logic [ObjW-1:0] clu[NumClu];
    logic [ObjW-1:0] mu[NumMu];
    logic [NumTrk-1:0] trk_valid;
    logic [NumClu-1:0] clu_valid;
    logic [NumMu-1:0] mu_valid;
    logic [NumTrk-1:0] primary;
    logic [ConeW-1:0] link_cone;
    logic [ConeW-1:0] muon_cone;
    logic [NumTrk-1:0] exp_mu_linked;
    logic [NumTrk-1:0] exp_clu_linked;
    int exp_clu_index[NumTrk];
    int out_cycle;

    function new(string case_name, int sector_in, int band_in);
      name = case_name;
      sector = sector_in;
      band = band_in;
      tok = '0;
      trk_valid = '0;
      clu_valid = '0;
      mu_valid = '0;
      primary = '0;
      foreach (trk[i]) trk[i] = '0;
      foreach (clu[i]) clu[i] = '0;
      foreach (mu[i]) mu[i] = '0;
    endfunction

    function void predict();
      exp_mu_linked  = '0;
      exp_clu_linked = '0;
      for (int m = 0; m < NumMu; m++) begin
        int best = -1;
        longint best_d2 = 0;
        if (!mu_valid[m]) continue;
        for (int t = 0; t < NumTrk; t++) begin
          longint d2;
          if (!trk_valid[t]) continue;
          d2 = dist2(mu[m], trk[t], sector);
          if (d2 == longint'(muon_cone)) boundary_pairs++;
          if (d2 <= longint'(muon_cone) && best >= 0 && d2 == best_d2) tied_wins++;
          if (d2 <= longint'(muon_cone) && (best < 0 || d2 < best_d2)) begin
            best = t;
            best_d2 = d2;
          end
        end
        if (best >= 0) exp_mu_linked[best] = 1'b1;
      end
      for (int t = 0; t < NumTrk; t++) begin
        int best = -1;
        longint best_d2 = 0;
        exp_clu_index[t] = 0;
        if (!trk_valid[t] || exp_mu_linked[t]) continue;
        for (int c = 0; c < NumClu; c++) begin
          longint d2;
          if (!clu_valid[c]) continue;
          d2 = dist2(trk[t], clu[c], sector);
          if (d2 == longint'(link_cone)) boundary_pairs++;
          if (d2 <= longint'(link_cone) && best >= 0 && d2 == best_d2) tied_wins++;
          if (d2 <= longint'(link_cone) && (best < 0 || d2 < best_d2)) begin
            best = c;
            best_d2 = d2;
          end
        end
        if (best >= 0) begin
          exp_clu_linked[t] = 1'b1;
          exp_clu_index[t]  = best;
        end
      end
    endfunction

    function string obj_text(logic [ObjW-1:0] obj);
      return $sformatf("eta %0d phi %0d lphi %0d", obj_eta(obj), obj_phi(obj), local_phi(obj, sector));
    endfunction

    function string describe();
      string s;
      s = $sformatf(
          "case %s sector %0d band %0d tok %02h link_cone %0d muon_cone %0d",
          name,
          sector,
          band,
          tok,
          link_cone,
          muon_cone
      );
      for (int m = 0; m < NumMu; m++) if (mu_valid[m]) s = {s, $sformatf("\n  mu%0d %s", m, obj_text(mu[m]))};
      for (int t = 0; t < NumTrk; t++) if (trk_valid[t]) s = {s, $sformatf("\n  trk%0d %s", t, obj_text(trk[t]))};
      for (int c = 0; c < NumClu; c++) if (clu_valid[c]) s = {s, $sformatf("\n  clu%0d %s", c, obj_text(clu[c]))};
      s = {s, $sformatf("\n  valid trk %06h clu %04h mu %01h", trk_valid, clu_valid, mu_valid)};
      return s;
    endfunction
  endclass

  // Each half is its own draw, because Verilator makes one 64-bit call of
  // {$urandom, $urandom}.
  function automatic logic [63:0] random_word();
    logic [31:0] high;
    logic [31:0] low;
    high = $urandom;
    low  = $urandom;
    return {high, low};
  endfunction

  // Object builders. The load stage hands the linker every object with its
  // region-local phi in place of the tie-break key, which no later stage needs.
  function automatic logic [ObjW-1:0] make_obj(int eta, int lphi, int sector);
    logic [ObjW-1:0] obj;
    obj = ObjW'(random_word());
    obj[`BRM_OBJ_ETA] = eta[`BRM_ETA_W-1:0];
    obj[`BRM_OBJ_PHI] = wrap_phi(lphi + SectorW * sector - LphiOffset);
    obj[`BRM_ROBJ_KEY] = `BRM_KEY_W'(wrap_phi(lphi));
    return obj;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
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

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Configuration banks
  function automatic logic [CfgW-1:0] make_bank(logic [ConeW-1:0] link_cone, logic [ConeW-1:0] muon_cone);
    logic [CfgW-1:0] bank;
    for (int i = 0; i < CfgW; i += 32) bank[i+:32] = $urandom;
    bank[`BRM_CFG_LINK_CONE] = link_cone;
    bank[`BRM_CFG_MUON_CONE] = muon_cone;
    return bank;
  endfunction

  // Scoreboard
  region_case pending[$];
  int regions_sent = 0;
  int regions_checked = 0;
  int links_mu = 0;
  int links_clu = 0;
  int hold_left = 0;
  int resets = 0;
  region_case holding;

  function automatic bit compare(region_case rc, string when);
    string err;
    err = "";
    if (out_tok !== rc.tok) err = {err, $sformatf("\n  token expected %02h observed %02h", rc.tok, out_tok)};
    if (m_trk_valid !== rc.trk_valid)
      err = {err, $sformatf("\n  m_trk_valid expected %06h observed %06h", rc.trk_valid, m_trk_valid)};
    if (m_clu_valid !== rc.clu_valid)
      err = {err, $sformatf("\n  m_clu_valid expected %04h observed %04h", rc.clu_valid, m_clu_valid)};
    if (m_trk_primary !== rc.primary)
      err = {err, $sformatf("\n  m_trk_primary expected %06h observed %06h", rc.primary, m_trk_primary)};
    for (int t = 0; t < NumTrk; t++) begin
      if (rc.trk_valid[t] && m_trk[t*ObjW+:ObjW] !== rc.trk[t])
        err = {err, $sformatf("\n  m_trk[%0d] expected %015h observed %015h", t, rc.trk[t], m_trk[t*ObjW+:ObjW])};
      if (m_trk_mu_linked[t] !== rc.exp_mu_linked[t])
        err = {
          err, $sformatf("\n  trk%0d mu_linked expected %0b observed %0b", t, rc.exp_mu_linked[t], m_trk_mu_linked[t])
        };
      if (m_trk_clu_linked[t] !== rc.exp_clu_linked[t])
        err = {
          err,
          $sformatf(
              "\n  trk%0d clu_linked expected %0b (index %0d) observed %0b (index %0d)",
              t,
              rc.exp_clu_linked[t],
              rc.exp_clu_index[t],
              m_trk_clu_linked[t],
              m_trk_clu_index[4*t+:4]
          )
        };
      else if (rc.exp_clu_linked[t] && int'(m_trk_clu_index[4*t+:4]) != rc.exp_clu_index[t])
        err = {
          err,
          $sformatf("\n  trk%0d clu_index expected %0d observed %0d", t, rc.exp_clu_index[t], m_trk_clu_index[4*t+:4])
        };
    end
    for (int c = 0; c < NumClu; c++)
    if (rc.clu_valid[c] && m_clu[c*ObjW+:ObjW] !== rc.clu[c])
      err = {err, $sformatf("\n  m_clu[%0d] expected %015h observed %015h", c, rc.clu[c], m_clu[c*ObjW+:ObjW])};
    if (err != "")
      report_mismatch($sformatf("linker mismatch (%s, cycle %0d)\n%s\nmismatches:%s", when, cycle, rc.describe(), err));
    return err != "";
  endfunction

  always @(negedge clk) begin
    if (!rst_n_sampled) begin
      if (out_start !== 1'b0) $fatal(1, "out_start %b in reset in cycle %0d", out_start, cycle);
    end else begin
      if (pending.size() > 0 && pending[0].out_cycle == cycle) begin
        if (out_start !== 1'b1) $fatal(1, "out_start missing in cycle %0d\n%s", cycle, pending[0].describe());
        holding   = pending.pop_front();
        hold_left = Period - 1;
        if (compare(holding, "first output cycle")) hold_left = 0;
        regions_checked++;
        for (int t = 0; t < NumTrk; t++) begin
          links_mu += holding.exp_mu_linked[t];
          links_clu += holding.exp_clu_linked[t];
        end
      end else begin
        if (out_start === 1'b1) $fatal(1, "unexpected out_start in cycle %0d", cycle);
        if (hold_left > 0) begin
          void'(compare(holding, "output hold window"));
          hold_left--;
        end
      end
    end
  end

  // Driver. Values set at a negedge belong to the next cycle.
  function automatic void drive(region_case rc);
    logic [CfgW-1:0] bank;
    bank = rc.tok[EpochBit] ? cfg_bank1 : cfg_bank0;
    rc.link_cone = bank[`BRM_CFG_LINK_CONE];
    rc.muon_cone = bank[`BRM_CFG_MUON_CONE];
    rc.predict();
    in_start = 1'b1;
    in_tok   = rc.tok;
    for (int t = 0; t < NumTrk; t++) s_trk[t*ObjW+:ObjW] = rc.trk[t];
    for (int c = 0; c < NumClu; c++) s_clu[c*ObjW+:ObjW] = rc.clu[c];
    for (int m = 0; m < NumMu; m++) s_mu[m*ObjW+:ObjW] = rc.mu[m];
    s_trk_valid = rc.trk_valid;
    s_clu_valid = rc.clu_valid;
    s_mu_valid = rc.mu_valid;
    s_trk_primary = rc.primary;
    rc.out_cycle = cycle + Latency;
    pending.push_back(rc);
    regions_sent++;
  endfunction

  task automatic issue(region_case rc, int gap);
    drive(rc);
    @(negedge clk);
    in_start = 1'b0;
    repeat (Period - 2) @(negedge clk);

    // Scramble the inputs outside the window to catch late reads
    if (gap > 0) begin
      @(negedge clk);
      scramble();
      repeat (gap - 1) @(negedge clk);
    end
  endtask

  task automatic send(region_case rc, int gap);
    @(negedge clk);
    issue(rc, gap);
  endtask

  // Reset lands a number of cycles after the start of the second of two
  // regions. Both are lost, and the third starts in the first cycle after reset.
  task automatic reset_in_traffic(int when);
    region_case rc;
    send(random_case(-1), 0);
    @(negedge clk);
    drive(random_case(-2));
    @(negedge clk);
    in_start = 1'b0;
    repeat (when - 1) @(negedge clk);
    rst_n = 1'b0;
    resets++;

    // The outputs of the cycle in which rst_n falls are still checked, so the
    // model is cleared one cycle later.
    @(negedge clk);
    pending.delete();
    hold_left = 0;
    repeat (ResetCycles - 1) @(negedge clk);
    rst_n = 1'b1;
    rc = random_case(-3);
    rc.name = $sformatf("first region after reset %0d cycles into a region", when);
    issue(rc, 0);
    send(random_case(-4), 0);
    drain();
  endtask

  task automatic scramble();
    for (int i = 0; i < NumTrk * ObjW; i += 32) s_trk[i+:32] = $urandom;
    for (int i = 0; i < NumClu * ObjW; i += 32) s_clu[i+:32] = $urandom;
    for (int i = 0; i < NumMu * ObjW; i += 32) s_mu[i+:32] = $urandom;
    s_trk_valid = NumTrk'($urandom);
    s_clu_valid = NumClu'($urandom);
    s_mu_valid = NumMu'($urandom);
    s_trk_primary = NumTrk'($urandom);
    in_tok = 6'($urandom);
  endtask

  task automatic drain();
    while (pending.size() > 0 || hold_left > 0) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic set_banks(logic [ConeW-1:0] link0, logic [ConeW-1:0] muon0, logic [ConeW-1:0] link1,
                           logic [ConeW-1:0] muon1);
    drain();
    cfg_bank0 = make_bank(link0, muon0);
    cfg_bank1 = make_bank(link1, muon1);
  endtask

  function automatic region_case new_case(string name, int sector, int band, bit epoch);
    region_case rc;
    rc = new(name, sector, band);
    rc.tok = 6'($urandom);
    rc.tok[EpochBit] = epoch;
    rc.primary = NumTrk'($urandom);
    return rc;
  endfunction

  // Directed cases
  task automatic directed_cases();
    region_case rc;
    set_banks(`BRM_DEF_LINK_CONE, `BRM_DEF_MUON_CONE, 20'd100, 20'd400);

    // Equal distance ties: clusters 2, 5, 9 all at d2 = 25 from track 0
    rc = new_case("tie three clusters", 1, 1, 0);
    rc.trk[0] = make_obj(10, 20, 1);
    rc.trk_valid = 24'h1;
    rc.clu[9] = make_obj(10, 25, 1);
    rc.clu[5] = make_obj(13, 24, 1);
    rc.clu[2] = make_obj(5, 20, 1);
    rc.clu[7] = make_obj(16, 20, 1);
    rc.clu_valid = 16'h02a4;
    send(rc, 0);

    // Tie at the phi wrap: cluster 1 one unit across -720/719, cluster 3 one unit inside
    rc = new_case("tie across phi wrap", 0, 1, 0);
    rc.trk[4] = make_obj(0, wrap_phi(719 + LphiOffset), 0);
    rc.trk_valid = 24'h10;
    rc.clu[1] = make_obj(0, wrap_phi(-720 + LphiOffset), 0);
    rc.clu[3] = make_obj(0, wrap_phi(718 + LphiOffset), 0);
    rc.clu[0] = make_obj(0, wrap_phi(700 + LphiOffset), 0);
    rc.clu_valid = 16'h000b;
    send(rc, 0);

    // Cone boundary: d2 == cone links, one more does not
    rc = new_case("cluster on cone boundary", 2, 0, 0);
    rc.trk[0] = make_obj(-500, 0, 2);
    rc.trk[1] = make_obj(-300, 100, 2);
    rc.trk[2] = make_obj(-700, -100, 2);
    rc.trk_valid = 24'h7;
    rc.clu[0] = make_obj(-477, 0, 2);
    rc.clu[1] = make_obj(-300 + 23, 101, 2);
    rc.clu[2] = make_obj(-700 + 20, -100 - 12, 2);
    rc.clu[3] = make_obj(-700 - 20, -100 + 13, 2);
    rc.clu_valid = 16'h000f;
    send(rc, 0);

    // Boundary in the other bank and the epoch bit
    rc = new_case("boundary in bank 1", 2, 0, 1);
    rc.trk[0] = make_obj(-500, 0, 2);
    rc.trk[1] = make_obj(-300, 100, 2);
    rc.trk[2] = make_obj(-400, 50, 2);
    rc.trk_valid = 24'h7;
    rc.clu[0] = make_obj(-490, 0, 2);
    rc.clu[1] = make_obj(-300 + 6, 108, 2);
    rc.clu[2] = make_obj(-400 + 8, 56, 2);
    rc.clu_valid = 16'h0007;
    rc.mu[0] = make_obj(-500 + 12, 16, 2);
    rc.mu[1] = make_obj(-300 + 12, 116, 2);
    rc.mu_valid = 4'h3;
    send(rc, 0);

    // No cluster inside the cone
    rc = new_case("no cluster in cone", 3, 2, 0);
    for (int t = 0; t < 6; t++) rc.trk[t] = make_obj(200 + 100 * t, -150 + 50 * t, 3);
    rc.trk_valid = 24'h3f;
    for (int c = 0; c < 16; c++) rc.clu[c] = make_obj(250 + 100 * (c % 6), -120 + 50 * (c % 6), 3);
    rc.clu_valid = 16'hffff;
    send(rc, 0);

    // Two muons choose the same track, a third has no track inside
    rc = new_case("muons share a track", 4, 1, 0);
    rc.trk[0] = make_obj(0, 0, 4);
    rc.trk[1] = make_obj(10, 0, 4);
    rc.trk[2] = make_obj(-100, 100, 4);
    rc.trk_valid = 24'h7;
    rc.clu[0] = make_obj(2, 0, 4);
    rc.clu[1] = make_obj(-100, 104, 4);
    rc.clu_valid = 16'h3;
    rc.mu[0] = make_obj(3, 1, 4);
    rc.mu[1] = make_obj(-4, -2, 4);
    rc.mu[2] = make_obj(100, -150, 4);
    rc.mu_valid = 4'h7;
    send(rc, 0);

    // Muon tie between tracks 3 and 7, and the muon-linked track loses its cluster
    rc = new_case("muon tie", 5, 2, 0);
    rc.trk[7] = make_obj(500, 30, 5);
    rc.trk[3] = make_obj(500, -30, 5);
    rc.trk[5] = make_obj(560, 0, 5);
    rc.trk_valid = 24'h0a8;
    rc.mu[2] = make_obj(500, 0, 5);
    rc.mu_valid = 4'h4;
    rc.clu[0] = make_obj(500, -30, 5);
    rc.clu[1] = make_obj(500, 31, 5);
    rc.clu_valid = 16'h3;
    send(rc, 0);

    // Invalid entries sitting on the best positions, and zeroed invalid entries at the origin
    rc = new_case("invalid entries", 3, 1, 0);
    rc.trk[0] = make_obj(0, 120, 3);
    rc.trk[1] = make_obj(0, -120, 3);
    rc.trk[2] = make_obj(15, 120, 3);
    rc.trk[5] = make_obj(-12, -120, 3);
    rc.trk_valid = 24'h000003 | 24'h000020;
    rc.clu[0] = make_obj(10, 120, 3);
    rc.clu[1] = make_obj(0, 120, 3);
    rc.clu[2] = make_obj(-10, -120, 3);
    rc.clu[3] = '0;
    rc.clu_valid = 16'h0005;
    rc.mu[0] = make_obj(14, 120, 3);
    rc.mu[1] = make_obj(-12, -121, 3);
    rc.mu[3] = make_obj(0, -120, 3);
    rc.mu_valid = 4'h9;
    send(rc, 0);

    // Zero data in invalid slots at eta 0, global phi 0, next to valid objects
    rc = new_case("zeroed invalid slots", 3, 1, 1);
    rc.trk[0] = make_obj(3, -116, 3);
    rc.trk_valid = 24'h1;
    rc.clu[0] = make_obj(-7, -110, 3);
    rc.clu_valid = 16'h1;
    rc.mu[0] = make_obj(1, -119, 3);
    rc.mu_valid = 4'h0;
    send(rc, 0);

    // Non-contiguous valid masks
    rc = new_case("sparse valid masks", 1, 0, 0);
    for (int t = 0; t < NumTrk; t++) rc.trk[t] = make_obj(-300 - 3 * t, 4 * t - 40, 1);
    for (int c = 0; c < NumClu; c++) rc.clu[c] = make_obj(-300 - 5 * c, 6 * c - 41, 1);
    for (int m = 0; m < NumMu; m++) rc.mu[m] = make_obj(-300 - 20 * m, 30 * m - 40, 1);
    rc.trk_valid = 24'ha5c3e1;
    rc.clu_valid = 16'h6c35;
    rc.mu_valid  = 4'ha;
    send(rc, 0);

    // Extremes of eta in an end-cap band
    rc = new_case("band edges", 0, 0, 0);
    rc.trk[0] = make_obj(EtaMin, LphiLow, 0);
    rc.trk[1] = make_obj(-EtaInner - 1, LphiHigh, 0);
    rc.trk_valid = 24'h3;
    rc.clu[0] = make_obj(-EtaInner - 1, LphiLow, 0);
    rc.clu[1] = make_obj(EtaMin, LphiHigh, 0);
    rc.clu_valid = 16'h3;
    send(rc, 0);

    // Full region, everything near one point, all valid
    for (int k = 0; k < 6; k++) begin
      rc = new_case("full 24 x 16 x 4", k, k % 3, k[0]);
      for (int t = 0; t < NumTrk; t++) rc.trk[t] = make_obj(rand_range(-8, 8), rand_range(-8, 8), k);
      for (int c = 0; c < NumClu; c++) rc.clu[c] = make_obj(rand_range(-8, 8), rand_range(-8, 8), k);
      for (int m = 0; m < NumMu; m++) rc.mu[m] = make_obj(rand_range(-8, 8), rand_range(-8, 8), k);
      rc.trk_valid = '1;
      rc.clu_valid = '1;
      rc.mu_valid  = '1;
      send(rc, 0);
    end

    // Cone zero: only coincident objects link
    set_banks(20'd0, 20'd0, (1 << ConeW) - 1, (1 << ConeW) - 1);
    rc = new_case("cone zero", 2, 1, 0);
    rc.trk[0] = make_obj(7, 7, 2);
    rc.trk[1] = make_obj(8, 7, 2);
    rc.trk[2] = make_obj(50, 50, 2);
    rc.trk_valid = 24'h7;
    rc.clu[4] = make_obj(8, 7, 2);
    rc.clu[6] = make_obj(7, 7, 2);
    rc.clu[9] = make_obj(7, 7, 2);
    rc.clu_valid = 16'h0250;
    rc.mu[1] = make_obj(50, 50, 2);
    rc.mu_valid = 4'h2;
    send(rc, 0);

    // Largest cone across a whole end-cap region
    rc = new_case("largest cone", 0, 2, 1);
    rc.trk[0] = make_obj(EtaMax, LphiHigh, 0);
    rc.trk[1] = make_obj(EtaInner, LphiLow, 0);
    rc.trk_valid = 24'h3;
    rc.clu[5] = make_obj(EtaInner, LphiLow, 0);
    rc.clu_valid = 16'h0020;
    rc.mu[0] = make_obj(EtaInner, LphiLow, 0);
    rc.mu_valid = 4'h1;
    send(rc, 0);
    drain();
  endtask

  // Offsets that land exactly on the cone of each bank, link 0, link 1, muon 0, muon 1
  int boundary_eta[4];
  int boundary_phi[4];

  function automatic logic [ObjW-1:0] near_obj(logic [ObjW-1:0] anchor, int deta, int dphi, int sector, int eta_low,
                                               int eta_high);
    int swap;
    int unsigned flip_eta;
    int unsigned flip_phi;
    if ($urandom % 2) begin
      swap = deta;
      deta = dphi;
      dphi = swap;
    end
    if ($urandom % 4 == 0) dphi += ($urandom % 2) ? 1 : -1;

    // Both signs are drawn before use, because Verilator 5.052 evaluates
    // equal $urandom conditions of adjacent statements once
    flip_eta = $urandom;
    flip_phi = $urandom;
    if (flip_eta % 2) deta = -deta;
    if (flip_phi % 2) dphi = -dphi;
    return make_obj(
        clamp(
            obj_eta(anchor) + deta, eta_low, eta_high
        ),
        clamp(
            local_phi(anchor, sector) + dphi, LphiLow, LphiHigh
        ),
        sector
    );
  endfunction

  // Random object around the region centre, clamped to its band
  function automatic logic [ObjW-1:0] scatter_obj(int sector, int eta_c, int lphi_c, int radius,
                                                  int step, int eta_low, int eta_high);
    return make_obj(
        clamp(
            eta_c + step * rand_range(-radius, radius), eta_low, eta_high
        ),
        clamp(
            lphi_c + step * rand_range(-radius, radius), LphiLow, LphiHigh
        ),
        sector
    );
  endfunction

  // Random regions
  function automatic region_case random_case(int index);
    region_case rc;
    int sector, band, style, eta_low, eta_high, radius, eta_c, lphi_c, step;
    int num_trk, num_clu, num_mu;
    int unsigned pick;
    sector = rand_range(0, 5);
    band = rand_range(0, 2);
    rc = new_case($sformatf("random %0d", index), sector, band, $urandom % 2);
    band_range(band, eta_low, eta_high);
    style = rand_range(0, 3);
    radius = style == 0 ? 400 : rand_range(3, 60);
    step = style == 3 ? rand_range(2, 6) : 1;
    eta_c = rand_range(eta_low, eta_high);
    lphi_c = rand_range(LphiLow, LphiHigh);
    pick = $urandom;
    num_trk = (pick % 3 == 0) ? NumTrk : rand_range(0, NumTrk);
    pick = $urandom;
    num_clu = (pick % 3 == 0) ? NumClu : rand_range(0, NumClu);
    num_mu = rand_range(0, NumMu);

    for (int t = 0; t < NumTrk; t++)
    rc.trk[t] = scatter_obj(sector, eta_c, lphi_c, radius, step, eta_low, eta_high);
    for (int c = 0; c < NumClu; c++)
    rc.clu[c] = scatter_obj(sector, eta_c, lphi_c, radius, step, eta_low, eta_high);
    for (int m = 0; m < NumMu; m++)
    rc.mu[m] = scatter_obj(sector, eta_c, lphi_c, radius, step, eta_low, eta_high);

    // Some clusters and muons on the cone boundary of a track, or one unit outside
    if ($urandom % 3 == 0) begin
      int link_eta = rc.tok[EpochBit] ? boundary_eta[1] : boundary_eta[0];
      int link_phi = rc.tok[EpochBit] ? boundary_phi[1] : boundary_phi[0];
      int muon_eta = rc.tok[EpochBit] ? boundary_eta[3] : boundary_eta[2];
      int muon_phi = rc.tok[EpochBit] ? boundary_phi[3] : boundary_phi[2];
      for (int c = 0; c < NumClu; c++) begin
        int unsigned near;
        near = $urandom;
        if (near % 2)
          rc.clu[c] = near_obj(rc.trk[rand_range(0, NumTrk-1)], link_eta, link_phi, sector, eta_low, eta_high);
      end
      for (int m = 0; m < NumMu; m++) begin
        int unsigned near;
        near = $urandom;
        if (near % 2)
          rc.mu[m] = near_obj(rc.trk[rand_range(0, NumTrk-1)], muon_eta, muon_phi, sector, eta_low, eta_high);
      end
    end

    rc.trk_valid = (num_trk == NumTrk) ? '1 : NumTrk'((1 << num_trk) - 1);
    rc.clu_valid = (num_clu == NumClu) ? '1 : NumClu'((1 << num_clu) - 1);
    rc.mu_valid  = NumMu'((1 << num_mu) - 1);
    if ($urandom % 8 == 0) begin
      rc.trk_valid = NumTrk'($urandom);
      rc.clu_valid = NumClu'($urandom);
      rc.mu_valid  = NumMu'($urandom);
    end

    // Invalid entries: zero, garbage or copies of valid objects
    for (int t = 0; t < NumTrk; t++) if (!rc.trk_valid[t] && $urandom % 2) rc.trk[t] = '0;
    for (int c = 0; c < NumClu; c++) if (!rc.clu_valid[c] && $urandom % 2) rc.clu[c] = rc.trk[rand_range(0, NumTrk-1)];
    for (int m = 0; m < NumMu; m++) if (!rc.mu_valid[m] && $urandom % 2) rc.mu[m] = rc.trk[rand_range(0, NumTrk-1)];
    return rc;
  endfunction

  task automatic random_banks();
    logic [ConeW-1:0] cone[4];
    for (int i = 0; i < 4; i++) begin
      int unsigned pick;
      boundary_eta[i] = rand_range(0, (i < 2) ? 40 : 80);
      boundary_phi[i] = rand_range(0, (i < 2) ? 40 : 80);
      // Drawn before use, because Verilator 5.052 moves an unrolled $urandom
      // condition past the next iteration's draws
      pick = $urandom;
      cone[i] = ConeW'(boundary_eta[i] * boundary_eta[i] + boundary_phi[i] * boundary_phi[i]);
      if (pick % 8 == 0) cone[i] = ConeW'(rand_range(0, 400_000));
    end
    set_banks(cone[0], cone[2], cone[1], cone[3]);
  endtask

  task automatic random_regions();
    for (int i = 0; i < RandomRegions; i++) begin
      if (i % RandomPhase == 0) random_banks();
      send(random_case(i), ($urandom % 5 == 0) ? rand_range(1, 30) : 0);
    end
    drain();
  endtask

  initial begin
    void'($urandom(Seed));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    directed_cases();
    random_regions();
    foreach (ResetPoints[i]) reset_in_traffic(ResetPoints[i]);
    repeat (5) @(negedge clk);
    if (errors > 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED %0d regions, %0d muon links, %0d cluster links, %0d pairs on the cone, %0d ties, %0d resets",
             regions_checked, links_mu, links_clu, boundary_pairs, tied_wins, resets);
    $finish;
  end

endmodule
`default_nettype wire
