`default_nettype none
// Regionizer under worst-case single-region load and random events, run after
// the unit cases of tb_regionizer
`include "brm_defs.vh"

module tb_regionizer_load (
    input  logic start,
    output logic done
);

  localparam int N_LINKS = 20;
  localparam int N_REGIONS = 18;
  localparam int N_TRK_LINKS = 12;
  localparam int N_CLU_LINKS = 6;
  localparam int ROBJ_W = 58;
  localparam int PERIOD = 60;
  localparam int T_FIRST = 20;
  localparam int N_WORST_LATE = 50;
  localparam int N_WORST = 50;
  localparam int N_RANDOM = 150;
  localparam int N_FORCED = 20;
  localparam int N_EVENTS = N_WORST_LATE + N_WORST + N_RANDOM + N_FORCED;
  localparam int FORCED_REGION = 7;
  localparam int FORCED_CLOSE = 70;
  localparam int MAX_OBJ = 20;
  localparam int CAP[3] = '{24, 16, 4};

  logic clk = 0;
  logic rst_n = 0;
  always #1 if (start) clk = ~clk;

  logic [N_LINKS-1:0] s_obj_valid;
  logic [N_LINKS*47-1:0] s_obj_data;
  logic [N_LINKS*5-1:0] s_obj_pos;
  logic [N_LINKS-1:0] s_eoe;
  logic close;
  logic rpt_valid;
  logic [N_REGIONS-1:0] rpt_overrun;
  logic [N_REGIONS*3*9-1:0] rpt_drops;
  logic [N_REGIONS*24*ROBJ_W-1:0] m_bank_trk;
  logic [N_REGIONS*16*ROBJ_W-1:0] m_bank_clu;
  logic [N_REGIONS*4*ROBJ_W-1:0] m_bank_mu;
  logic [N_REGIONS*5-1:0] m_bank_trk_cnt;
  logic [N_REGIONS*5-1:0] m_bank_clu_cnt;
  logic [N_REGIONS*3-1:0] m_bank_mu_cnt;
  logic [N_REGIONS-1:0] s_bank_pop;

  brm_regionizer dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_obj_valid   (s_obj_valid),
      .s_obj_data    (s_obj_data),
      .s_obj_pos     (s_obj_pos),
      .s_eoe         (s_eoe),
      .close         (close),
      .rpt_valid     (rpt_valid),
      .rpt_overrun   (rpt_overrun),
      .rpt_drops     (rpt_drops),
      .m_bank_trk    (m_bank_trk),
      .m_bank_clu    (m_bank_clu),
      .m_bank_mu     (m_bank_mu),
      .m_bank_trk_cnt(m_bank_trk_cnt),
      .m_bank_clu_cnt(m_bank_clu_cnt),
      .m_bank_mu_cnt (m_bank_mu_cnt),
      .s_bank_pop    (s_bank_pop)
  );

  // Stimulus tables
  logic [46:0] obj_word[N_EVENTS][N_LINKS][MAX_OBJ];
  int obj_time[N_EVENTS][N_LINKS][MAX_OBJ];
  int obj_count[N_EVENTS][N_LINKS];
  int eoe_time[N_EVENTS][N_LINKS];
  int close_time[N_EVENTS];
  bit forced[N_EVENTS];

  function automatic int link_type(int l);
    return (l < N_TRK_LINKS) ? 0 : (l < N_TRK_LINKS + N_CLU_LINKS) ? 1 : 2;
  endfunction

  function automatic int link_limit(int l);
    return (link_type(l) == 2) ? 8 : 20;
  endfunction

  function automatic int t0(int e);
    return T_FIRST + PERIOD * e;
  endfunction

  // Region geometry
  function automatic int fold_phi(int phi);
    int q = phi + 720;
    while (q < 0) q += 1440;
    while (q >= 1440) q -= 1440;
    return q;
  endfunction

  function automatic bit holds(int r, int eta, int phi, output bit core);
    int k = r / 3;
    int b = r % 3;
    int q = fold_phi(phi);
    int d = ((q - 240 * k + 57) % 1440 + 1440) % 1440;
    bit sector_hold = d < 354;
    bit sector_core = (q / 240) == k;
    bit band_hold, band_core;
    case (b)
      0: begin
        band_hold = eta < -127;
        band_core = eta < -184;
      end
      1: begin
        band_hold = (eta >= -241) && (eta < 241);
        band_core = (eta >= -184) && (eta < 184);
      end
      default: begin
        band_hold = eta >= 127;
        band_core = eta >= 184;
      end
    endcase
    core = sector_core && band_core;
    return sector_hold && band_hold;
  endfunction

  function automatic logic [46:0] make_word(int pt, int eta, int phi);
    logic [46:0] w;
    w = {1'($urandom), 10'($urandom), 11'(phi), 11'(eta), 14'(pt)};
    return w;
  endfunction

  // Expected bank of one event, region and type
  function automatic void expect_bank(int e, int r, int t, output logic [ROBJ_W-1:0] list[$],
                                      output int drops);
    logic [ROBJ_W-1:0] all[$];
    all = {};
    for (int l = 0; l < N_LINKS; l++) begin
      if (link_type(l) != t) continue;
      for (int k = 0; k < obj_count[e][l]; k++) begin
        logic [46:0] w = obj_word[e][l][k];
        bit core;
        if (holds(r, $signed(w[24:14]), $signed(w[35:25]), core))
          all.push_back({core, 5'(l), 5'(k), w});
      end
    end

    // Insertion sort, pT descending, key ascending
    for (int i = 1; i < all.size(); i++) begin
      logic [ROBJ_W-1:0] x = all[i];
      int j = i - 1;
      while (j >= 0 && ((all[j][13:0] < x[13:0]) || (all[j][13:0] == x[13:0] && all[j][56:47] > x[56:47]))) begin
        all[j+1] = all[j];
        j--;
      end
      all[j+1] = x;
    end
    list = {};
    for (int i = 0; i < all.size() && i < CAP[t]; i++) list.push_back(all[i]);
    drops = all.size() - list.size();
  endfunction

  // Event generation
  int pick_phi[$] = '{
      -720,
      -719,
      719,
      718,
      -663,
      -777,
      -537,
      -423,
      -480,
      -183,
      -297,
      -240,
      -57,
      0,
      57,
      183,
      240,
      297,
      423,
      480,
      537,
      663,
      719,
      -1,
      1,
      296,
      -481
  };
  int pick_eta[$] = '{
      -1024,
      -242,
      -241,
      -240,
      -185,
      -184,
      -183,
      -128,
      -127,
      -126,
      0,
      126,
      127,
      128,
      183,
      184,
      185,
      240,
      241,
      242,
      1023
  };

  task automatic make_event(int e, int mode, int region);
    for (int l = 0; l < N_LINKS; l++) begin
      int n, start, beat_time;
      if (mode != 2 && link_type(l) == 0) begin
        // Every track of the event in one region
        int k = region / 3;
        int b = region % 3;
        n = 20;
        start = (mode == 0) ? 12 : 11;
        for (int o = 0; o < n; o++) begin
          int q = 240 * k + 57 + $urandom_range(0, 125);
          int phi = q - 720;
          int eta = (b == 0) ? -300 - $urandom_range(
              0, 400
          ) : (b == 1) ? -126 + $urandom_range(
              0, 252
          ) : 300 + $urandom_range(
              0, 400
          );
          int pt = ($urandom_range(0, 3) == 0) ? 100 : $urandom_range(1, 16383);
          obj_word[e][l][o] = make_word(pt, eta, phi);
          obj_time[e][l][o] = start + o;
        end
        obj_count[e][l] = n;
        eoe_time[e][l]  = start + n;
        continue;
      end
      n = $urandom_range(0, link_limit(l));
      if (mode != 2 || $urandom_range(0, 3) == 0) n = link_limit(l);
      start = $urandom_range(1, 32 - n);
      beat_time = start;
      for (int o = 0; o < n; o++) begin
        int phi, eta, pt;
        phi = ($urandom_range(0, 1)) ? pick_phi[$urandom_range(0, pick_phi.size()-1)] +
            $urandom_range(0, 2) - 1 : $urandom_range(0, 1439) - 720;
        if (phi > 719) phi = 719;
        eta = ($urandom_range(0, 1)) ? pick_eta[$urandom_range(0, pick_eta.size()-1)] :
            $urandom_range(0, 800) - 400;
        pt = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : $urandom_range(1, 16383);
        obj_word[e][l][o] = make_word(pt, eta, phi);
        obj_time[e][l][o] = beat_time;
        // Gaps while the window has room
        if ((beat_time + 1 + (n - o - 1) < 31) && $urandom_range(0, 3) == 0) beat_time += 2;
        else beat_time += 1;
      end
      obj_count[e][l] = n;
      eoe_time[e][l]  = (n == 0) ? start : beat_time;
    end
  endtask

  // Cycle counter and drive
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic int event_at(int c);
    int e = (c - T_FIRST) / PERIOD;
    if (c < T_FIRST || e >= N_EVENTS) return -1;
    return e;
  endfunction

  always @(negedge clk) begin
    int e, t;
    s_obj_valid <= '0;
    s_obj_data  <= '0;
    s_obj_pos   <= '0;
    s_eoe       <= '0;
    close       <= 1'b0;
    s_bank_pop  <= '0;
    e = event_at(cycle);
    if (e >= 0) begin
      t = cycle - t0(e);
      for (int l = 0; l < N_LINKS; l++) begin
        for (int o = 0; o < obj_count[e][l]; o++) begin
          if (obj_time[e][l][o] == t) begin
            s_obj_valid[l] <= 1'b1;
            s_obj_data[l*47+:47] <= obj_word[e][l][o];
            s_obj_pos[l*5+:5] <= 5'(o);
          end
        end
        if (eoe_time[e][l] == t) s_eoe[l] <= 1'b1;
      end
    end

    // Close and bank pops come a cycle ahead of the cycle they act in
    for (int ev = 0; ev < N_EVENTS; ev++) begin
      if (cycle == t0(ev) + close_time[ev] - 1) close <= 1'b1;
      for (int r = 0; r < N_REGIONS; r++) begin
        if (cycle == t0(ev) + 88 + 20 * (r % 3)) s_bank_pop[r] <= 1'b1;
      end
    end
  end

  // Store write monitor
  int filled[N_REGIONS][3];
  int last_write[N_EVENTS];
  int last_complete[N_EVENTS];

  task automatic note_store(int r, int t, bit complete, bit write);
    int ev = filled[r][t] + (complete ? 1 : 0);
    if (complete) begin
      if (filled[r][t] < N_EVENTS && cycle > last_complete[filled[r][t]])
        last_complete[filled[r][t]] = cycle;
      filled[r][t]++;
    end
    if (write && ev < N_EVENTS && cycle > last_write[ev]) last_write[ev] = cycle;
  endtask

  for (genvar r = 0; r < N_REGIONS; r++) begin : g_mon
    always @(posedge clk) begin
      if (rst_n) begin
        note_store(r, 0, dut.g_region[r].u_trk.u_store.s_complete,
                   |dut.g_region[r].u_trk.u_store.new_ok);
        note_store(r, 1, dut.g_region[r].u_clu.u_store.s_complete,
                   |dut.g_region[r].u_clu.u_store.new_ok);
        note_store(r, 2, dut.g_region[r].u_mu.u_store.s_complete,
                   |dut.g_region[r].u_mu.u_store.new_ok);
      end
    end
  end

  // Bank outputs of region r by object type, tracks, clusters then muons
  function automatic int bank_count(int r, int t);
    case (t)
      0: return int'(m_bank_trk_cnt[r*5+:5]);
      1: return int'(m_bank_clu_cnt[r*5+:5]);
      default: return int'(m_bank_mu_cnt[r*3+:3]);
    endcase
  endfunction

  function automatic logic [ROBJ_W-1:0] bank_entry(int r, int t, int i);
    case (t)
      0: return m_bank_trk[(24*r+i)*ROBJ_W+:ROBJ_W];
      1: return m_bank_clu[(16*r+i)*ROBJ_W+:ROBJ_W];
      default: return m_bank_mu[(4*r+i)*ROBJ_W+:ROBJ_W];
    endcase
  endfunction

  // Checks at the report and at every load
  int checked_banks = 0;
  int checked_objects = 0;
  int total_drops = 0;
  int forced_checked = 0;

  task automatic fail(string what);
    $display("FAIL at cycle %0d: %s", cycle, what);
    $fatal(1, "regionizer load test failed");
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int ev = 0; ev < N_EVENTS; ev++) begin
        // The report strobe comes in the cycle of the close, its fields a cycle later
        if (cycle == t0(ev) + close_time[ev] && !rpt_valid)
          fail($sformatf("event %0d: no report strobe with the close", ev));
        if (cycle == t0(ev) + close_time[ev] + 1) begin
          logic [N_REGIONS-1:0] want_overrun;
          want_overrun = forced[ev] ? N_REGIONS'(1) << FORCED_REGION : '0;
          if (rpt_valid) fail($sformatf("event %0d: report strobe a cycle after the close", ev));
          if (rpt_overrun != want_overrun)
            fail($sformatf("event %0d: overrun %h, expected %h", ev, rpt_overrun, want_overrun));
          for (int r = 0; r < N_REGIONS; r++) begin
            for (int t = 0; t < 3; t++) begin
              logic [ROBJ_W-1:0] list[$];
              int drops;
              if (forced[ev] && r == FORCED_REGION && t == 0) continue;
              expect_bank(ev, r, t, list, drops);
              if (rpt_drops[(3*r+t)*9+:9] != 9'(drops))
                fail($sformatf(
                     "event %0d region %0d type %0d: drops %0d, expected %0d",
                     ev,
                     r,
                     t,
                     rpt_drops[(3*r+t)*9+:9],
                     drops
                     ));
              total_drops += drops;
            end
          end
        end

        // Bank of every region at the load of its slot
        for (int r = 0; r < N_REGIONS; r++) begin
          if (cycle == t0(ev) + 89 + 20 * (r % 3)) begin
            for (int t = 0; t < 3; t++) begin
              logic [ROBJ_W-1:0] list[$];
              int drops, count;
              logic [ROBJ_W-1:0] got;
              if (forced[ev] && r == FORCED_REGION && t == 0) begin
                if (bank_count(r, 0) > 24) fail("forced bank above its cap");
                forced_checked++;
                continue;
              end
              expect_bank(ev, r, t, list, drops);
              count = bank_count(r, t);
              if (count != list.size())
                fail($sformatf(
                     "event %0d region %0d type %0d: count %0d, expected %0d",
                     ev,
                     r,
                     t,
                     count,
                     list.size()
                     ));
              for (int i = 0; i < CAP[t]; i++) begin
                logic [ROBJ_W-1:0] want;
                want = (i < list.size()) ? list[i] : '0;
                got  = bank_entry(r, t, i);
                if (got !== want)
                  fail($sformatf(
                       "event %0d region %0d type %0d entry %0d: got %h, expected %h",
                       ev,
                       r,
                       t,
                       i,
                       got,
                       want
                       ));
              end
              checked_banks++;
              checked_objects += list.size();
            end
          end
        end
      end
    end
  end

  // Run
  initial begin
    int worst_late, worst, worst_random, worst_complete;
    done = 1'b0;
    wait (start);

    // Checkers off until the reset copies of this instance have seen the reset
    $assertoff;
    for (int e = 0; e < N_EVENTS; e++) begin
      last_write[e] = -1;
      last_complete[e] = -1;
    end
    for (int r = 0; r < N_REGIONS; r++) for (int t = 0; t < 3; t++) filled[r][t] = 0;
    void'($urandom(32'd20261220));
    for (int e = 0; e < N_EVENTS; e++) begin
      close_time[e] = 88;
      forced[e] = 0;
      if (e < N_WORST_LATE) make_event(e, 0, 4);
      else if (e < N_WORST_LATE + N_WORST) make_event(e, 1, 15);
      else if (e < N_WORST_LATE + N_WORST + N_RANDOM || e % 2 == 0) make_event(e, 2, 0);
      else begin
        // Close before the region can complete
        make_event(e, 1, FORCED_REGION);
        close_time[e] = FORCED_CLOSE;
        forced[e] = 1;
      end
    end
    repeat (5) @(posedge clk);
    $asserton;
    #1 rst_n = 1;
    wait (cycle == t0(N_EVENTS - 1) + 89 + 60);
    worst_late = 0;
    worst = 0;
    worst_random = 0;
    worst_complete = 0;
    for (int e = 0; e < N_EVENTS; e++) begin
      int write_time, complete_time;
      write_time = last_write[e] - t0(e);
      complete_time = last_complete[e] - t0(e);
      if (e < N_WORST_LATE) worst_late = (write_time > worst_late) ? write_time : worst_late;
      else if (e < N_WORST_LATE + N_WORST) worst = (write_time > worst) ? write_time : worst;
      else worst_random = (write_time > worst_random) ? write_time : worst_random;
      if (complete_time > worst_complete) worst_complete = complete_time;
      if (forced[e]) continue;
      if (write_time > 87) fail($sformatf("event %0d: last store write at t = %0d", e, write_time));
    end
    $display(
        "last store write: worst-case late arrivals t = %0d, worst case t = %0d, random t = %0d",
        worst_late, worst, worst_random);
    $display("latest completion push t = %0d", worst_complete);
    if (forced_checked != N_FORCED / 2) fail("forced banks not all seen");
    $display(
        "load passed %0d events (%0d force-closed), %0d banks, %0d objects checked, %0d drops, worst last store write t = %0d",
        N_EVENTS, N_FORCED / 2, checked_banks, checked_objects, total_drops,
        (worst_late > worst) ? worst_late : worst);
    done = 1'b1;
  end

  initial begin
    wait (start);
    #(2 * (T_FIRST + PERIOD * (N_EVENTS + 4) + 200));
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
`default_nettype wire
