`default_nettype none
// Pile-up weight engine unit testbench
`include "brm_defs.vh"

module tb_pu_weight;
  import brm_tb_pkg::*;

  localparam int NumCand = `BRM_N_CAND;
  localparam int NumCharged = `BRM_CAP_TRK;
  localparam int NumNeutral = `BRM_CAP_CLU;
  localparam int CandW = `BRM_CAND_W;
  localparam int WcandW = `BRM_WCAND_W;
  localparam int Latency = `BRM_L_WEIGHT;
  localparam int Period = `BRM_SLOT_PERIOD;
  localparam int PtMax = (1 << `BRM_PT_W) - 1;
  localparam int CutMax = (1 << `BRM_CONE_W) - 1;
  localparam int WeightMax = (1 << `BRM_PU_WT_W) - 1;
  localparam int AlphaMin = -(1 << (`BRM_ALPHA_W - 1));
  localparam int AlphaMax = (1 << (`BRM_ALPHA_W - 1)) - 1;
  localparam int EtaMin = -(1 << (`BRM_ETA_W - 1));
  localparam int EtaMax = (1 << (`BRM_ETA_W - 1)) - 1;
  localparam int LphiMin = -(1 << (`BRM_LPHI_W - 1));
  localparam int LphiMax = (1 << (`BRM_LPHI_W - 1)) - 1;
  localparam int LphiHeld = SectorW / 2 + Halo;

  // Region token is {epoch, ctx[2:0], slot[1:0]}, and slot j is eta band j
  localparam int EpochBit = 5;
  localparam int DefaultEvents = 1000;
  localparam int WatchdogBase = 100_000;
  localparam int WatchdogPerEvent = 100;
  localparam int DefaultSeed = 24_733;
  localparam int ResetCycles = 3;
  localparam int ResetPoints[10] = '{1, 2, 5, 12, 19, 20, 21, 31, 32, 45};

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      in_start = 1'b0;
  logic [               5:0] in_tok = '0;
  logic [ NumCand*CandW-1:0] s_cand = '0;
  logic [          CfgW-1:0] cfg_bank0 = '0;
  logic [          CfgW-1:0] cfg_bank1 = '0;
  logic                      out_start;
  logic [               5:0] out_tok;
  logic [NumCand*WcandW-1:0] m_wcand;

  brm_pu_weight u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_start (in_start),
      .in_tok   (in_tok),
      .s_cand   (s_cand),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .out_start(out_start),
      .out_tok  (out_tok),
      .m_wcand  (m_wcand)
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
  int watchdog_cycles = WatchdogBase;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // The driver changes rst_n at the same falling edge as the output check, so
  // the check goes by the reset that the unit saw at the last rising edge.
  logic rst_n_sampled = 1'b0;
  always @(posedge clk) rst_n_sampled <= rst_n;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // One region and its expected records
  class region_case;
    string name;
    logic [5:0] tok;
    logic [CandW-1:0] cand[NumCand];
    brm_cfg cfg;
    longint activity[NumCand];
    int weight[NumCand];
    logic [WcandW-1:0] expected[NumCand];
    int out_cycle;

    function new(string case_name, brm_cfg case_cfg);
      name = case_name;
      cfg  = case_cfg;
      tok  = {1'b0, 3'($urandom), 2'd1};
      foreach (cand[i]) cand[i] = '0;
    endfunction

    function int band();
      return int'(tok[1:0]);
    endfunction

    function bit valid(int i);
      return cand[i][`BRM_CAND_VALID];
    endfunction

    function int pt(int i);
      return int'(cand[i][`BRM_CAND_PT]);
    endfunction

    function int eta(int i);
      return sext(cand[i][`BRM_CAND_ETA], `BRM_ETA_W);
    endfunction

    function int lphi(int i);
      return sext(cand[i][`BRM_CAND_LPHI], `BRM_LPHI_W);
    endfunction

    function void set(int i, int ctype, int pt, int eta, int phi, int lphi, bit primary);
      logic [CandW-1:0] rec;
      for (int b = 0; b < CandW; b += 32) rec[b+:32] = $urandom;
      rec[`BRM_CAND_VALID] = 1'b1;
      rec[`BRM_CAND_TYPE] = 3'(ctype);
      rec[`BRM_CAND_PT] = `BRM_PT_W'(pt);
      rec[`BRM_CAND_ETA] = `BRM_ETA_W'(eta);
      rec[`BRM_CAND_PHI] = `BRM_PHI_W'(phi);
      rec[`BRM_CAND_LPHI] = `BRM_LPHI_W'(lphi);
      rec[`BRM_CAND_PRIMARY] = primary;
      if (ctype >= int'(`BRM_TYPE_NEUTRAL)) begin
        rec[`BRM_CAND_CHARGE] = 1'b0;
        rec[`BRM_CAND_Z0] = '0;
      end
      cand[i] = rec;
    endfunction

    // Charged candidate at a region-local position
    function void charged(int i, int pt, int eta, int lphi, bit primary);
      set(i, rand_range(1, 3), pt, eta, wrap_phi(lphi + 240 * rand_range(0, 5) - 600), lphi,
          primary);
    endfunction

    function void neutral(int i, int pt, int eta, int lphi);
      set(NumCharged + i, rand_range(4, 5), pt, eta, wrap_phi(lphi + 240 * rand_range(0, 5) - 600),
          lphi, 1'($urandom));
    endfunction

    // Invalid records carry random bits to show that they are ignored
    function void invalid(int i);
      for (int b = 0; b < CandW; b += 32) cand[i][b+:32] = $urandom;
      cand[i][`BRM_CAND_VALID] = 1'b0;
    endfunction

    function void predict();
      int nb_eta [$];
      int nb_lphi[$];
      int nb_pt  [$];
      for (int i = 0; i < NumCharged; i++) begin
        if (valid(i) && cand[i][`BRM_CAND_PRIMARY]) begin
          nb_eta.push_back(eta(i));
          nb_lphi.push_back(lphi(i));
          nb_pt.push_back(pt(i));
        end
      end
      for (int i = 0; i < NumCand; i++) begin
        activity[i] = 0;
        if (i < NumCharged) begin
          weight[i] = cand[i][`BRM_CAND_PRIMARY] ? PuOne : 0;
        end else begin
          activity[i] = brm_model::neighbour_sum(cfg, eta(i), lphi(i), nb_eta, nb_lphi, nb_pt);
          weight[i]   = brm_model::weight(cfg, band(), activity[i]);
        end
        expected[i] = '0;
        expected[i][`BRM_WCAND_CAND] = cand[i];
        expected[i][`BRM_WCAND_WEIGHT] = `BRM_WEIGHT_W'(brm_model::weight_field(weight[i]));
        expected[i][`BRM_WCAND_WPT] = `BRM_WPT_W'(brm_model::weighted_pt(pt(i), weight[i]));
      end
    endfunction

    function string describe();
      string s;
      string line;
      s = $sformatf("case %s tok %02h band %0d\n  config %s", name, tok, band(), cfg.text());
      s = {s, $sformatf("\n  weights band %0d:", band())};
      for (int t = 0; t < PuWtN; t++) s = {s, $sformatf(" %0d", cfg.pu_weight[band()][t])};
      for (int i = 0; i < NumCand; i++) begin
        if (!valid(i)) continue;
        line = $sformatf(
            "\n  cand%0d type %0d primary %0b",
            i,
            cand[i][`BRM_CAND_TYPE],
            cand[i][`BRM_CAND_PRIMARY]
        );
        line = {line, $sformatf(" pt %0d eta %0d lphi %0d", pt(i), eta(i), lphi(i))};
        if (i >= NumCharged) begin
          line = {line, $sformatf(" sum %0d", activity[i])};
          if (activity[i] != 0)
            line = {line, $sformatf(" alpha %0d", brm_model::alpha(activity[i]))};
          line = {line, $sformatf(" w %0d", weight[i])};
        end
        line = {
          line,
          $sformatf(
              " -> weight %0d wpt %0d", expected[i][`BRM_WCAND_WEIGHT], expected[i][`BRM_WCAND_WPT]
          )
        };
        s = {s, line};
      end
      return s;
    endfunction
  endclass

  // Scoreboard
  region_case pending[$];
  region_case holding;
  int hold_left = 0;
  int resets = 0;
  int regions_sent = 0;
  int regions_checked = 0;
  int neutrals_checked = 0;
  int neutrals_with_sum = 0;
  int neutrals_saturated = 0;
  int neutrals_interpolated = 0;
  int bank_loads = 0;

  function automatic bit compare(region_case rc, string when);
    string err;
    logic [WcandW-1:0] got;
    err = "";
    if (out_tok !== rc.tok)
      err = {err, $sformatf("\n  token expected %02h observed %02h", rc.tok, out_tok)};
    for (int i = 0; i < NumCand; i++) begin
      got = m_wcand[i*WcandW+:WcandW];
      if (got[`BRM_WCAND_CAND] !== rc.cand[i])
        err = {
          err,
          $sformatf(
              "\n  cand%0d record changed: expected %016h observed %016h",
              i,
              rc.cand[i],
              got[`BRM_WCAND_CAND]
          )
        };
      else if (rc.valid(
              i
          ) && (got[`BRM_WCAND_WEIGHT] !== rc.expected[i][`BRM_WCAND_WEIGHT] ||
                got[`BRM_WCAND_WPT] !== rc.expected[i][`BRM_WCAND_WPT]))
        err = {
          err,
          $sformatf(
              "\n  cand%0d expected weight %0d wpt %0d observed weight %0d wpt %0d",
              i,
              rc.expected[i][`BRM_WCAND_WEIGHT],
              rc.expected[i][`BRM_WCAND_WPT],
              got[`BRM_WCAND_WEIGHT],
              got[`BRM_WCAND_WPT]
          )
        };
    end
    if (err != "")
      report_mismatch(
          $sformatf(
          "weight mismatch (%s, cycle %0d)\n%s\nmismatches:%s", when, cycle, rc.describe(), err));
    return err != "";
  endfunction

  function automatic void count(region_case rc);
    int u;
    regions_checked++;
    for (int i = NumCharged; i < NumCand; i++) begin
      if (!rc.valid(i)) continue;
      neutrals_checked++;
      if (rc.activity[i] == 0) continue;
      neutrals_with_sum++;
      if (rc.activity[i] == PuSumMax) neutrals_saturated++;
      u = brm_model::alpha(rc.activity[i]) - rc.cfg.pu_alpha0[rc.band()];
      if (u >= 0 && u < (PuWtN - 1) * 8192) neutrals_interpolated++;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n_sampled) begin
      if (out_start !== 1'b0) $fatal(1, "out_start %b in reset in cycle %0d", out_start, cycle);
    end else begin
      if (pending.size() > 0 && pending[0].out_cycle == cycle) begin
        if (out_start !== 1'b1)
          $fatal(1, "out_start missing in cycle %0d\n%s", cycle, pending[0].describe());
        holding   = pending.pop_front();
        hold_left = Period - 1;
        if (compare(holding, "first output cycle")) hold_left = 0;
        count(holding);
      end else begin
        if (out_start !== 1'b0) $fatal(1, "unexpected out_start %b in cycle %0d", out_start, cycle);
        if (hold_left > 0) begin
          void'(compare(holding, "output hold window"));
          hold_left--;
        end
      end
    end
  end

  // Configuration banks. A bank is rewritten only when no region of its
  // parity is in flight, and at least one region slot before it is used.
  brm_cfg bank_cfg[2];
  int bank_busy[2] = '{-1, -1};
  int bank_ready[2] = '{0, 0};

  function automatic bit bank_free(int parity);
    return cycle > bank_busy[parity];
  endfunction

  function automatic void load_bank(int parity, brm_cfg cfg);
    if (!bank_free(parity)) $fatal(1, "testbench rewrote bank %0d while in use", parity);
    bank_cfg[parity]   = cfg;
    bank_ready[parity] = cycle + Period;
    if (parity == 0) cfg_bank0 = cfg.bank();
    else cfg_bank1 = cfg.bank();
    bank_loads++;
  endfunction

  // Driver. Values set at a negedge belong to the next cycle.
  function automatic void drive(region_case rc);
    int parity;
    parity = int'(rc.tok[EpochBit]);
    if (bank_cfg[parity] != rc.cfg || cycle < bank_ready[parity])
      $fatal(1, "testbench started %s before its bank was loaded", rc.name);
    rc.predict();
    in_start = 1'b1;
    in_tok   = rc.tok;
    for (int i = 0; i < NumCand; i++) s_cand[i*CandW+:CandW] = rc.cand[i];
    rc.out_cycle = cycle + Latency;
    bank_busy[parity] = rc.out_cycle + Period;
    pending.push_back(rc);
    regions_sent++;
  endfunction

  // Rest of the region period after the start cycle, then the gap
  task automatic finish_region(int gap);
    @(negedge clk);
    in_start = 1'b0;
    repeat (Period - 2) @(negedge clk);

    // Scramble the inputs outside the window to catch late reads
    if (gap > 0) begin
      @(negedge clk);
      for (int i = 0; i < NumCand * CandW; i += 32) s_cand[i+:32] = $urandom;
      in_tok = 6'($urandom);
      repeat (gap - 1) @(negedge clk);
    end
  endtask

  task automatic issue(region_case rc, int gap);
    drive(rc);
    finish_region(gap);
  endtask

  task automatic send(region_case rc, int gap);
    @(negedge clk);
    issue(rc, gap);
  endtask

  // A directed region takes the bank of the other parity than the last one,
  // and waits for it when its configuration is new
  int last_parity = 1;

  task automatic send_directed(region_case rc);
    int parity;
    parity = 1 - last_parity;
    last_parity = parity;
    rc.tok[EpochBit] = 1'(parity);
    @(negedge clk);
    if (bank_cfg[parity] != rc.cfg) begin
      while (!bank_free(parity)) @(negedge clk);
      load_bank(parity, rc.cfg);
      while (cycle < bank_ready[parity]) @(negedge clk);
    end
    issue(rc, 0);
  endtask

  task automatic drain();
    while (pending.size() > 0 || hold_left > 0) @(negedge clk);
    @(negedge clk);
  endtask

  // Geometry helpers
  function automatic bit offset_for(int d2, output int deta, output int dphi);
    for (int a = 0; a * a <= d2; a++) begin
      for (int b = a; a * a + b * b <= d2; b++) begin
        if (a * a + b * b == d2) begin
          deta = b;
          dphi = a;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  function automatic int representable(int d2, int step);
    int deta;
    int dphi;
    while (!offset_for(d2, deta, dphi)) d2 += step;
    return d2;
  endfunction

  function automatic int band_eta(int band);
    case (band)
      0: return rand_range(EtaMin, -(EtaSplit - Halo) - 1);
      1: return rand_range(-(EtaSplit + Halo), EtaSplit + Halo - 1);
      default: return rand_range(EtaSplit - Halo, EtaMax);
    endcase
  endfunction

  // Configurations
  function automatic brm_cfg random_cfg();
    brm_cfg c;
    int kind;
    c = new();
    for (int n = 0; n < NDz; n++) c.dz_cut[n] = rand_range(0, 1023);
    c.link_cone = rand_range(0, CutMax);
    c.muon_cone = rand_range(0, CutMax);
    c.pu_rmin   = ($urandom % 4 == 0) ? rand_range(0, 2000) : rand_range(0, 30);
    case ($urandom % 4)
      0: c.pu_r0 = rand_range(0, CutMax);
      1: c.pu_r0 = CutMax;
      default: c.pu_r0 = rand_range(500, 12000);
    endcase
    for (int b = 0; b < NBands; b++) begin
      c.pu_alpha0[b] = ($urandom % 4 == 0) ? rand_range(AlphaMin, AlphaMax) :
          rand_range(-200_000, 100_000);
      kind = $urandom % 5;
      for (int t = 0; t < PuWtN; t++) begin
        case (kind)
          0: c.pu_weight[b][t] = rand_range(0, WeightMax);
          1:
          c.pu_weight[b][t] = (t == 0) ? rand_range(0, 4000) :
              clamp(c.pu_weight[b][t-1] + rand_range(0, 4000), 0, WeightMax);
          2:
          c.pu_weight[b][t] = (t == 0) ? rand_range(60000, WeightMax) :
              clamp(c.pu_weight[b][t-1] - rand_range(0, 4000), 0, WeightMax);
          3: c.pu_weight[b][t] = rand_range(65000, WeightMax);
          default: ;  // default tables
        endcase
      end
    end
    return c;
  endfunction

  // Alpha origin placed so that a sum of about s interpolates in the table
  function automatic brm_cfg sensitive_cfg(int rmin2, int r0_2, longint s);
    brm_cfg c;
    c = new();
    c.pu_rmin = rmin2;
    c.pu_r0 = r0_2;
    for (int b = 0; b < NBands; b++) begin
      c.pu_alpha0[b] = brm_model::alpha(s) - 5 * 8192 - 1234;
      for (int t = 0; t < PuWtN; t++) c.pu_weight[b][t] = 1000 + 2000 * t;
    end
    return c;
  endfunction

  // Random region content
  function automatic region_case random_case(string name, brm_cfg cfg, int band);
    region_case rc;
    int centres;
    int centre_eta[4];
    int centre_lphi[4];
    int spread;
    int valid_pct;
    int primary_pct;
    int pt_max;
    int k;
    rc = new(name, cfg);
    rc.tok[1:0] = 2'(band);
    centres = rand_range(1, 4);
    for (int j = 0; j < centres; j++) begin
      centre_eta[j]  = band_eta(band);
      centre_lphi[j] = rand_range(-LphiHeld, LphiHeld);
    end
    spread = ($urandom % 3 == 0) ? 120 : 25;
    valid_pct = rand_range(20, 100);
    primary_pct = rand_range(0, 100);
    pt_max = ($urandom % 4 == 0) ? PtMax : ($urandom % 2 == 0) ? 2000 : 100;
    for (int i = 0; i < NumCand; i++) begin
      int eta;
      int lphi;
      int pt;
      if (rand_range(1, 100) > valid_pct) begin
        rc.invalid(i);
        continue;
      end
      k   = rand_range(0, centres - 1);
      eta = clamp(centre_eta[k] + rand_range(-spread, spread), EtaMin, EtaMax);
      if (band == 0) eta = clamp(eta, EtaMin, -(EtaSplit - Halo) - 1);
      if (band == 1) eta = clamp(eta, -(EtaSplit + Halo), EtaSplit + Halo - 1);
      if (band == 2) eta = clamp(eta, EtaSplit - Halo, EtaMax);
      lphi = clamp(centre_lphi[k] + rand_range(-spread, spread), -LphiHeld, LphiHeld);
      pt   = ($urandom % 20 == 0) ? 0 : rand_range(1, pt_max);
      if (i < NumCharged) rc.charged(i, pt, eta, lphi, rand_range(1, 100) <= primary_pct);
      else rc.neutral(i - NumCharged, pt, eta, lphi);
    end
    return rc;
  endfunction

  // Events of three regions (bands 0 to 2) back to back, each event on one
  // parity. A change of parity is a commit with a new configuration, loaded
  // while the previous event's last region starts. Fixed content repeats the
  // same regions in every event.
  task automatic event_stream(string name, int events, int commit_pct, int gap_pct,
                              region_case fixed[$], brm_cfg cfgs[$]);
    int parity;
    int next_parity;
    brm_cfg next_cfg;
    region_case rc;
    int gap;
    parity = last_parity;
    next_cfg = cfgs.size() > 0 ? cfgs[0] : random_cfg();
    next_parity = 1 - parity;
    @(negedge clk);
    while (!bank_free(next_parity)) @(negedge clk);
    load_bank(next_parity, next_cfg);
    while (cycle < bank_ready[next_parity]) @(negedge clk);
    for (int e = 0; e < events; e++) begin
      parity = next_parity;
      for (int slot = 0; slot < NBands; slot++) begin
        if (fixed.size() > 0) begin
          rc = new($sformatf("%s event %0d slot %0d", name, e, slot), bank_cfg[parity]);
          rc.cand = fixed[slot].cand;
        end else begin
          rc = random_case($sformatf("%s event %0d slot %0d", name, e, slot), bank_cfg[parity],
                           slot);
        end
        rc.tok = {1'(parity), 3'(e), 2'(slot)};
        gap = (rand_range(1, 100) <= gap_pct) ? rand_range(1, 25) : 0;
        @(negedge clk);
        drive(rc);

        // Commit for the next event while this event's last region starts
        if (slot == NBands - 1 && e + 1 < events && rand_range(1, 100) <= commit_pct) begin
          next_parity = 1 - parity;
          next_cfg = (cfgs.size() > 0) ? cfgs[(e+1)%cfgs.size()] : random_cfg();
          load_bank(next_parity, next_cfg);
        end
        finish_region(gap);
      end
    end
    last_parity = parity;
  endtask

  // Directed cases
  task automatic directed_cases();
    region_case rc;
    brm_cfg def;
    brm_cfg c;
    int deta;
    int dphi;
    int d2;
    int edge_d2[4];
    bit edge_in[4];
    int table_values[4];
    def = new();
    table_values = '{WeightMax, 65_504, 65_503, PuOne};

    rc = new("neutral with no neighbour, default tables", def);
    rc.neutral(0, 800, 10, -20);
    rc.charged(0, 300, 400, 150, 1);
    send_directed(rc);

    c = def.copy();
    for (int b = 0; b < NBands; b++) c.pu_weight[b][0] = 12_345;
    rc = new("neutral with no neighbour, non-zero first weight", c);
    rc.neutral(3, 800, 10, -20);
    rc.neutral(15, 9000, -100, 170);
    send_directed(rc);

    // Annulus edges. Each region holds one neutral and one neighbour at an
    // exact d2, and the table is steep there, so inclusion shows in w.
    edge_d2 = '{9, 10, 4225, 4226};
    edge_in = '{0, 1, 1, 0};
    foreach (edge_d2[n]) begin
      void'(offset_for(edge_d2[n], deta, dphi));
      c = sensitive_cfg(9, 4226, brm_model::term(400, edge_d2[n]));
      rc = new(
          $sformatf(
              "neighbour at d2 %0d with RMIN2 9 and R0_2 4226, %s",
              edge_d2[n],
              edge_in[n] ? "inside" : "outside"
          ),
          c
      );
      rc.neutral(0, 1000, 30, 12);
      rc.charged(5, 400, 30 + deta, 12 - dphi, 1);
      send_directed(rc);
    end

    // Default cuts, whose own values are no sums of two squares except RMIN2
    edge_d2 = '{
        int'(`BRM_DEF_PU_RMIN),
        representable(int'(`BRM_DEF_PU_RMIN) + 1, 1),
        representable(int'(`BRM_DEF_PU_R0) - 1, -1),
        representable(int'(`BRM_DEF_PU_R0), 1)
    };
    edge_in = '{0, 1, 1, 0};
    foreach (edge_d2[n]) begin
      void'(offset_for(edge_d2[n], deta, dphi));
      c = sensitive_cfg(def.pu_rmin, def.pu_r0, brm_model::term(400, edge_d2[n]));
      rc = new(
          $sformatf(
              "neighbour at d2 %0d with default cuts, %s",
              edge_d2[n],
              edge_in[n] ? "inside" : "outside"
          ),
          c
      );
      rc.tok[1:0] = 2'd2;
      rc.neutral(7, 1000, 500, -40);
      rc.charged(23, 400, 500 - dphi, -40 + deta, 1);
      send_directed(rc);
    end

    // All 24 primary charged inside one neutral's cone
    rc = new("24 primary neighbours of one neutral", def);
    rc.neutral(0, 3000, 0, 0);
    for (int i = 0; i < NumCharged; i++) begin
      do begin
        deta = rand_range(-60, 60);
        dphi = rand_range(-60, 60);
        d2   = deta * deta + dphi * dphi;
      end while (d2 <= def.pu_rmin || d2 >= def.pu_r0);
      rc.charged(i, rand_range(1, 4000), deta, dphi, 1);
    end
    send_directed(rc);

    // Saturated sums: maximum pT just outside RMIN2
    c = def.copy();
    c.pu_rmin = 4;
    rc = new("24 neighbours of maximum pT at d2 = RMIN2 + 1", c);
    for (int n = 0; n < NumNeutral; n++)
      rc.neutral(n, (n == 0) ? PtMax : rand_range(1, 5000), 0, 0);
    for (int i = 0; i < NumCharged; i++) rc.charged(i, PtMax, (i % 2) ? 1 : 2, (i % 2) ? 2 : -1, 1);
    send_directed(rc);

    rc = new("one neighbour of maximum pT at the smallest d2 above default RMIN2", def);
    d2 = representable(def.pu_rmin + 1, 1);
    void'(offset_for(d2, deta, dphi));
    rc.neutral(1, 2500, -300, 100);
    rc.charged(9, PtMax, -300 + deta, 100 + dphi, 1);
    send_directed(rc);

    // Weight and weighted pT saturation
    foreach (table_values[n]) begin
      c = def.copy();
      for (int b = 0; b < NBands; b++)
      for (int t = 0; t < PuWtN; t++) c.pu_weight[b][t] = table_values[n];
      rc = new($sformatf("every weight %0d, pT up to maximum", table_values[n]), c);
      for (int k = 0; k < NumNeutral; k++)
      rc.neutral(k, (k == 0) ? PtMax : rand_range(15_000, PtMax), 5 * k, -3 * k);
      rc.charged(0, 100, 3, 3, 1);
      send_directed(rc);
    end

    // Full region
    rc = new("16 neutrals and 24 primary charged, all in each other's cone", def);
    for (int i = 0; i < NumCharged; i++)
      rc.charged(i, rand_range(1, 3000), rand_range(-25, 25), rand_range(-25, 25), 1);
    for (int n = 0; n < NumNeutral; n++)
      rc.neutral(n, rand_range(1, 3000), rand_range(-25, 25), rand_range(-25, 25));
    send_directed(rc);

    // Pile-up charged candidates are no neighbours and get weight 0
    rc = new("pile-up charged next to the neutral, one primary further out", def);
    rc.neutral(2, 1500, 200, 50);
    rc.charged(0, 40, 200 + 30, 50 + 20, 1);
    for (int i = 1; i < NumCharged; i++) rc.charged(i, PtMax, 200 + (i % 5) - 2, 50 + 3, 0);
    send_directed(rc);

    rc = new("only pile-up charged", sensitive_cfg(5, 4728, 1000));
    for (int n = 0; n < NumNeutral; n++) rc.neutral(n, 700 + n, 4 * n, 2 * n);
    for (int i = 0; i < NumCharged; i++) rc.charged(i, 900, 4 * (i % 16) + 3, 2 * (i % 16), 0);
    send_directed(rc);

    // Invalid records marked primary next to a neutral
    rc = new("invalid primary records next to the neutral", def);
    rc.neutral(4, 1200, -50, -50);
    rc.charged(3, 60, -52, -47, 1);
    for (int i = 4; i < NumCharged; i++) begin
      rc.charged(i, PtMax, -50 + (i % 3), -50 - (i % 4), 1);
      rc.cand[i][`BRM_CAND_VALID] = 1'b0;
    end
    send_directed(rc);

    // Phi wrap: positions from global phi near +-720 through the region transform
    for (int sector = 0; sector < NSectors; sector += NSectors - 1) begin
      int neutral_phi[3];
      int charged_phi[6];
      neutral_phi = '{719, -720, 716};
      charged_phi = '{-720, -718, 719, 717, -715, 712};
      c = def.copy();
      c.pu_r0 = 400;
      rc = new($sformatf("neighbours across the phi wrap, sector %0d", sector), c);
      foreach (neutral_phi[n]) begin
        rc.set(NumCharged + n, int'(`BRM_TYPE_NEUTRAL), 600 + n, 20 * n, neutral_phi[n],
               region_lphi(phi_q(neutral_phi[n]), sector), 1'b0);
      end
      foreach (charged_phi[i]) begin
        rc.set(i, int'(`BRM_TYPE_CHARGED), 50 + 10 * i, 20 * (i % 3) + 1, charged_phi[i],
               region_lphi(phi_q(charged_phi[i]), sector), 1'b1);
      end
      send_directed(rc);
    end

    // Opposite edges of the local phi range are far apart, never a wrap
    c = def.copy();
    c.pu_r0 = CutMax;
    rc = new("neutral and neighbours at opposite local phi edges", c);
    rc.neutral(0, 2000, 0, -LphiHeld);
    rc.neutral(1, 2000, 0, LphiHeld);
    rc.charged(0, 500, 0, LphiHeld, 1);
    rc.charged(1, 500, 0, -LphiHeld, 1);
    send_directed(rc);

    // Every field at its extreme. The region transform never produces these
    // positions, but the record allows them.
    c = def.copy();
    c.pu_r0 = CutMax;
    c.pu_rmin = 0;
    rc = new("extreme eta and local phi fields", c);
    rc.neutral(0, PtMax, EtaMin, LphiMin);
    rc.neutral(1, PtMax, EtaMax, LphiMax);
    rc.neutral(2, PtMax, EtaMin + 500, LphiMax);
    rc.charged(0, PtMax, EtaMax, LphiMax, 1);
    rc.charged(1, PtMax, EtaMin, LphiMin, 1);
    rc.charged(2, 1, EtaMin + 499, LphiMax - 1, 1);
    send_directed(rc);

    drain();
  endtask

  // Weight tables committed between consecutive events, same regions in all
  task automatic commit_cases();
    region_case fixed[$];
    brm_cfg cfgs[$];
    brm_cfg c;
    for (int slot = 0; slot < NBands; slot++)
      fixed.push_back(random_case($sformatf("commit content %0d", slot), null, slot));
    for (int n = 0; n < 4; n++) begin
      c = new();
      for (int b = 0; b < NBands; b++) begin
        c.pu_alpha0[b] = -80_000 + 9000 * n;
        for (int t = 0; t < PuWtN; t++) c.pu_weight[b][t] = (n % 2) ? 2000 * t : 65_000 - 1500 * t;
      end
      c.pu_r0 = 3000 + 1000 * n;
      cfgs.push_back(c);
    end
    event_stream("commit", 8, 100, 0, fixed, cfgs);
    drain();
  endtask

  // Reset lands a number of cycles after the start of the second of two
  // regions. Both are lost, and the third starts in the first cycle after reset.
  task automatic reset_in_traffic(int when);
    region_case rc;
    int parity;
    parity = last_parity;
    rc = random_case("before reset", bank_cfg[parity], 0);
    rc.tok[EpochBit] = 1'(parity);
    send(rc, 0);
    rc = random_case("lost in reset", bank_cfg[parity], 1);
    rc.tok[EpochBit] = 1'(parity);
    @(negedge clk);
    drive(rc);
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
    rc = random_case($sformatf("first region after reset %0d cycles into a region", when),
                     bank_cfg[parity], 2);
    rc.tok[EpochBit] = 1'(parity);
    issue(rc, 0);
    rc = random_case("second region after reset", bank_cfg[parity], 0);
    rc.tok[EpochBit] = 1'(parity);
    send(rc, 0);
    drain();
  endtask

  initial begin
    region_case none[$];
    brm_cfg no_cfg[$];
    int seed;
    int events;
    if (!$value$plusargs("seed=%d", seed)) seed = DefaultSeed;
    if (!$value$plusargs("events=%d", events)) events = DefaultEvents;
    void'($urandom(seed));
    watchdog_cycles = WatchdogBase + WatchdogPerEvent * events;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    directed_cases();
    commit_cases();
    event_stream("random", events, 50, 10, none, no_cfg);
    drain();
    foreach (ResetPoints[i]) reset_in_traffic(ResetPoints[i]);
    repeat (5) @(negedge clk);
    if (errors > 0) $fatal(1, "%0d mismatches", errors);
    $display(
        "TEST PASSED %0d regions, %0d neutrals (%0d with neighbours, %0d saturated, %0d interpolated), %0d bank loads, %0d resets",
        regions_checked, neutrals_checked, neutrals_with_sum, neutrals_saturated,
        neutrals_interpolated, bank_loads, resets);
    $finish;
  end

endmodule
`default_nettype wire
