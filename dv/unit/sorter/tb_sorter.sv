`default_nettype none
// Region sorter unit testbench
`include "brm_defs.vh"

module tb_sorter;

  localparam int NumCand = `BRM_N_CAND;
  localparam int NumOut = `BRM_N_OUT_CAND;
  localparam int NumCharged = `BRM_CAP_TRK;
  localparam int WcandW = `BRM_WCAND_W;
  localparam int WptW = `BRM_WPT_W;
  localparam int Latency = `BRM_L_SORT;
  localparam int Period = `BRM_SLOT_PERIOD;
  localparam int RandomRegions = 6000;
  localparam int WatchdogCycles = 400_000;
  localparam int Seed = 16_061;
  localparam int ResetCycles = 3;
  localparam int ResetPoints[8] = '{1, 2, 3, 6, 10, 12, 18, 19};

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      in_start = 1'b0;
  logic [               5:0] in_tok = '0;
  logic [NumCand*WcandW-1:0] s_wcand = '0;
  logic                      out_start;
  logic [               5:0] out_tok;
  logic [ NumOut*WcandW-1:0] m_rank;
  logic [        NumOut-1:0] m_rank_valid;

  brm_sorter u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_start    (in_start),
      .in_tok      (in_tok),
      .s_wcand     (s_wcand),
      .out_start   (out_start),
      .out_tok     (out_tok),
      .m_rank      (m_rank),
      .m_rank_valid(m_rank_valid)
  );

  logic unit_done = 1'b0;
  logic pipe_back_done;

  always #5 if (!unit_done) clk = ~clk;

  // Weight stage, sorter and packer on the event schedule, once the unit cases are done
  tb_pipe_back u_pipe_back (
      .start(unit_done),
      .done (pipe_back_done)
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

  // Region case and reference model
  class region_case;
    string name;
    logic [5:0] tok;
    logic [WcandW-1:0] cand[NumCand];
    int exp_index[$];
    int out_cycle;

    function new(string case_name);
      name = case_name;
      tok  = 6'($urandom);
      foreach (cand[i]) cand[i] = '0;
    endfunction

    function bit eligible(int i);
      return cand[i][`BRM_CAND_VALID] && cand[i][`BRM_CAND_CORE] && cand[i][`BRM_WCAND_WPT] != 0;
    endfunction

    // Selection of the best remaining index, ties to the lower index
    function void predict();
      bit taken[NumCand];
      exp_index.delete();
      foreach (taken[i]) taken[i] = 1'b0;
      for (int n = 0; n < NumOut; n++) begin
        int best = -1;
        for (int i = 0; i < NumCand; i++)
        if (eligible(i) && !taken[i] && (best < 0 || cand[i][`BRM_WCAND_WPT] > cand[best][`BRM_WCAND_WPT])) best = i;
        if (best < 0) break;
        taken[best] = 1'b1;
        exp_index.push_back(best);
      end
    endfunction

    function string describe();
      string s;
      s = $sformatf("case %s tok %02h", name, tok);
      for (int i = 0; i < NumCand; i++)
      s = {
        s,
        $sformatf(
            "\n  cand%0d valid %0b core %0b wpt %0d record %024h",
            i,
            cand[i][`BRM_CAND_VALID],
            cand[i][`BRM_CAND_CORE],
            cand[i][`BRM_WCAND_WPT],
            cand[i]
        )
      };
      s = {s, "\n  expected order:"};
      foreach (exp_index[n]) s = {s, $sformatf(" %0d", exp_index[n])};
      return s;
    endfunction
  endclass

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic logic [WcandW-1:0] make_cand(int index, bit valid, bit core, int wpt);
    logic [WcandW-1:0] rec;
    for (int i = 0; i < WcandW; i += 32) rec[i+:32] = $urandom;
    rec[`BRM_CAND_VALID] = valid;
    rec[`BRM_CAND_CORE]  = core;
    rec[`BRM_WCAND_WPT]  = WptW'(wpt);
    rec[`BRM_CAND_TYPE]  = (index < NumCharged) ? `BRM_TYPE_CHARGED : `BRM_TYPE_NEUTRAL;
    return rec;
  endfunction

  // Scoreboard
  region_case pending[$];
  region_case holding;
  int hold_left = 0;
  int resets = 0;
  int regions_sent = 0;
  int regions_checked = 0;
  int ranked_total = 0;
  int eligible_count;
  int regions_under = 0;
  int regions_full = 0;
  int regions_over = 0;

  function automatic int index_of(region_case rc, logic [WcandW-1:0] rec);
    for (int i = 0; i < NumCand; i++) if (rc.cand[i] === rec) return i;
    return -1;
  endfunction

  function automatic bit compare(region_case rc, string when);
    string err;
    err = "";
    if (out_tok !== rc.tok) err = {err, $sformatf("\n  token expected %02h observed %02h", rc.tok, out_tok)};
    for (int n = 0; n < NumOut; n++) begin
      logic [WcandW-1:0] got;
      got = m_rank[n*WcandW+:WcandW];
      if (n < rc.exp_index.size()) begin
        if (m_rank_valid[n] !== 1'b1 || got !== rc.cand[rc.exp_index[n]])
          err = {
            err,
            $sformatf(
                "\n  place %0d expected cand%0d (wpt %0d) observed valid %0b cand%0d (wpt %0d)",
                n,
                rc.exp_index[n],
                rc.cand[rc.exp_index[n]][`BRM_WCAND_WPT],
                m_rank_valid[n],
                index_of(
                    rc, got
                ),
                got[`BRM_WCAND_WPT]
            )
          };
      end else if (m_rank_valid[n] !== 1'b0) begin
        err = {
          err,
          $sformatf(
              "\n  place %0d expected empty observed valid %0b cand%0d (wpt %0d)",
              n,
              m_rank_valid[n],
              index_of(
                  rc, got
              ),
              got[`BRM_WCAND_WPT]
          )
        };
      end
    end
    if (err != "")
      report_mismatch($sformatf("sorter mismatch (%s, cycle %0d)\n%s\nmismatches:%s", when, cycle, rc.describe(), err));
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
        ranked_total += holding.exp_index.size();
        eligible_count = 0;
        for (int i = 0; i < NumCand; i++) eligible_count += holding.eligible(i);
        if (eligible_count < NumOut) regions_under++;
        else if (eligible_count == NumOut) regions_full++;
        else regions_over++;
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
    rc.predict();
    in_start = 1'b1;
    in_tok   = rc.tok;
    for (int i = 0; i < NumCand; i++) s_wcand[i*WcandW+:WcandW] = rc.cand[i];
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
      for (int i = 0; i < NumCand * WcandW; i += 32) s_wcand[i+:32] = $urandom;
      in_tok = 6'($urandom);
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

  task automatic drain();
    while (pending.size() > 0 || hold_left > 0) @(negedge clk);
    @(negedge clk);
  endtask

  // Directed cases
  function automatic region_case core_count_case(string name, int count);
    region_case rc;
    int order[$];
    rc = new(name);
    for (int i = 0; i < NumCand; i++) order.push_back(i);
    order.shuffle();
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, 1'b0, rand_range(1, 5000));
    for (int n = 0; n < count; n++) rc.cand[order[n]][`BRM_CAND_CORE] = 1'b1;
    return rc;
  endfunction

  task automatic directed_cases();
    region_case rc;

    send(core_count_case("no core candidate", 0), 0);
    send(core_count_case("one core candidate", 1), 0);
    send(core_count_case("fewer than 16 core", 9), 0);
    send(core_count_case("exactly 16 core", NumOut), 0);
    send(core_count_case("17 core", NumOut + 1), 0);
    send(core_count_case("all 40 core", NumCand), 3);

    rc = new("all equal wpt");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, 1'b1, 777);
    send(rc, 0);

    rc = new("all equal maximum wpt");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, 1'b1, (1 << WptW) - 1);
    send(rc, 0);

    rc = new("equal wpt, odd indices core");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, i % 2, 1);
    send(rc, 0);

    rc = new("halo candidates above every core one");
    for (int i = 0; i < NumCand; i++)
      rc.cand[i] = (i % 3 == 0) ? make_cand(i, 1'b1, 1'b1, 100 + i) : make_cand(i, 1'b1, 1'b0, 900_000 + i);
    send(rc, 0);

    rc = new("invalid candidates above every valid one");
    for (int i = 0; i < NumCand; i++)
      rc.cand[i] = (i % 4 == 1) ? make_cand(i, 1'b1, 1'b1, 50 + i) : make_cand(i, 1'b0, 1'b1, 900_000 + i);
    send(rc, 0);

    rc = new("zero wpt candidates");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, 1'b1, (i % 2) ? 0 : 40 - i);
    send(rc, 0);

    rc = new("all zero wpt");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, 1'b1, 0);
    send(rc, 0);

    rc = new("all records zero");
    send(rc, 0);

    rc = new("ascending wpt");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, 1'b1, 1000 + i);
    send(rc, 0);

    rc = new("descending wpt");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, 1'b1, 1000 - i);
    send(rc, 0);

    rc = new("neutrals only");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, i >= NumCharged, 1'b1, rand_range(1, 3));
    send(rc, 0);

    rc = new("single bit wpt values");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, 1'b1, 1 << (i % WptW));
    send(rc, 0);

    rc = new("top and bottom of the wpt range");
    for (int i = 0; i < NumCand; i++) rc.cand[i] = make_cand(i, 1'b1, 1'b1, (i % 2) ? 1 : (1 << WptW) - 1 - i);
    send(rc, 5);
    drain();
  endtask

  // Random regions
  function automatic region_case random_case(int index);
    region_case rc;
    int style, wpt_max, core_pct, valid_pct, zero_pct;
    rc = new($sformatf("random %0d", index));
    style = rand_range(0, 3);
    case (style)
      0: wpt_max = 3;
      1: wpt_max = 40;
      2: wpt_max = 5000;
      default: wpt_max = (1 << WptW) - 1;
    endcase

    core_pct = rand_range(0, 100);
    valid_pct = rand_range(50, 100);
    zero_pct = rand_range(0, 30);
    for (int i = 0; i < NumCand; i++) begin
      bit valid = rand_range(1, 100) <= valid_pct;
      bit core = rand_range(1, 100) <= core_pct;
      int wpt = (rand_range(1, 100) <= zero_pct) ? 0 : rand_range(1, wpt_max);
      rc.cand[i] = make_cand(i, valid, core, wpt);
    end
    return rc;
  endfunction

  initial begin
    void'($urandom(Seed));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    directed_cases();
    for (int i = 0; i < RandomRegions; i++) send(random_case(i), ($urandom % 6 == 0) ? rand_range(1, 25) : 0);
    drain();
    foreach (ResetPoints[i]) reset_in_traffic(ResetPoints[i]);
    repeat (5) @(negedge clk);
    if (errors > 0) $fatal(1, "%0d mismatches", errors);
    unit_done = 1'b1;
    wait (pipe_back_done);
    $display(
        "TEST PASSED %0d regions (%0d under 16 eligible, %0d exactly 16, %0d over 16), %0d ranked candidates, %0d resets",
        regions_checked, regions_under, regions_full, regions_over, ranked_total, resets);
    $finish;
  end

endmodule
`default_nettype wire
