`default_nettype none
`include "brm_defs.vh"

// Tau sum and tau output units against a tau record and word model
module tb_tau_sumout;

  localparam int NCand = `BRM_JET_N_CAND;
  localparam int Half = NCand / 2;
  localparam int NTaus = `BRM_TAU_N;
  localparam int PtW = `BRM_JET_CAND_PT_W;
  localparam int SumW = `BRM_TAU_SUM_W;
  localparam int CountW = `BRM_TAU_COUNT_W;
  localparam int ChargeW = `BRM_TAU_CHARGE_W;
  localparam int EtaW = `BRM_ETA_W;
  localparam int PhiW = `BRM_PHI_W;
  localparam int Spacing = `BRM_EVENT_PERIOD;
  localparam int PtMax = (1 << PtW) - 1;

  // Lane schedule, in cycles after candidate beat 0
  localparam int TFrozenFirst = 48;
  localparam int TFrozenLast = 99;
  localparam int TStep0 = `BRM_TAU_T_STEP0;
  localparam int StepCycles = `BRM_TAU_STEP_CYCLES;
  localparam int TMask = TStep0 + 2;
  localparam int TDone = `BRM_TAU_T_LAST_READ + 1;
  localparam int TRecord = `BRM_TAU_T_RECORD;
  localparam int TOutFirst = `BRM_TAU_T_OUT_FIRST;
  localparam int TOutLast = `BRM_TAU_T_OUT_LAST;

  localparam int RandomEvents = 260;
  localparam int Seed = 4_127;
  localparam int WatchdogCycles = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic s_mask_valid = 1'b0;
  logic s_mask_half = 1'b0;
  logic [`BRM_TAU_STEP_W-1:0] s_mask_step = '0;
  logic [Half-1:0] s_mask_prong = '0;
  logic [Half-1:0] s_mask_strip = '0;
  logic [Half-1:0] s_mask_iso = '0;
  logic s_step_found = 1'b0;
  logic [EtaW-1:0] s_step_eta = '0;
  logic [PhiW-1:0] s_step_phi = '0;
  logic [NCand*PtW-1:0] s_bank_pt = '0;
  logic [NCand-1:0] s_bank_charge = '0;
  logic s_done = 1'b0;
  logic [31:0] s_done_id = '0;
  logic [9:0] s_done_flags = '0;
  logic [7:0] s_done_iso_rel = '0;
  logic s_done_overflow = 1'b0;

  wire rec_valid;
  wire [NTaus-1:0] rec_found;
  wire [NTaus*EtaW-1:0] rec_eta;
  wire [NTaus*PhiW-1:0] rec_phi;
  wire [NTaus*SumW-1:0] rec_pt;
  wire [NTaus*SumW-1:0] rec_iso;
  wire [NTaus*CountW-1:0] rec_prongs;
  wire [NTaus*CountW-1:0] rec_strips;
  wire [NTaus*ChargeW-1:0] rec_charge;
  wire [31:0] rec_id;
  wire [9:0] rec_flags;
  wire [7:0] rec_iso_rel;
  wire rec_overflow;

  wire [63:0] tdata;
  wire tvalid;
  wire tlast;
  wire [47:0] tuser;
  wire ev_overflow;

  brm_tau_sum u_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_mask_valid   (s_mask_valid),
      .s_mask_half    (s_mask_half),
      .s_mask_step    (s_mask_step),
      .s_mask_prong   (s_mask_prong),
      .s_mask_strip   (s_mask_strip),
      .s_mask_iso     (s_mask_iso),
      .s_step_found   (s_step_found),
      .s_step_eta     (s_step_eta),
      .s_step_phi     (s_step_phi),
      .s_bank_pt      (s_bank_pt),
      .s_bank_charge  (s_bank_charge),
      .s_done         (s_done),
      .s_done_id      (s_done_id),
      .s_done_flags   (s_done_flags),
      .s_done_iso_rel (s_done_iso_rel),
      .s_done_overflow(s_done_overflow),
      .m_rec_valid    (rec_valid),
      .m_rec_found    (rec_found),
      .m_rec_eta      (rec_eta),
      .m_rec_phi      (rec_phi),
      .m_rec_pt       (rec_pt),
      .m_rec_iso      (rec_iso),
      .m_rec_prongs   (rec_prongs),
      .m_rec_strips   (rec_strips),
      .m_rec_charge   (rec_charge),
      .m_rec_id       (rec_id),
      .m_rec_flags    (rec_flags),
      .m_rec_iso_rel  (rec_iso_rel),
      .m_rec_overflow (rec_overflow)
  );

  brm_tau_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_rec_valid      (rec_valid),
      .s_rec_found      (rec_found),
      .s_rec_eta        (rec_eta),
      .s_rec_phi        (rec_phi),
      .s_rec_pt         (rec_pt),
      .s_rec_iso        (rec_iso),
      .s_rec_prongs     (rec_prongs),
      .s_rec_strips     (rec_strips),
      .s_rec_charge     (rec_charge),
      .s_rec_id         (rec_id),
      .s_rec_flags      (rec_flags),
      .s_rec_iso_rel    (rec_iso_rel),
      .s_rec_overflow   (rec_overflow),
      .m_axis_tau_tdata (tdata),
      .m_axis_tau_tvalid(tvalid),
      .m_axis_tau_tlast (tlast),
      .m_axis_tau_tuser (tuser),
      .ev_tau_overflow  (ev_overflow)
  );

  // One event as the cone and the frozen bank present it
  class tau_event;
    int j;
    string label;
    bit [PtW-1:0] pt[NCand];
    bit charge[NCand];
    bit [NCand-1:0] prong[NTaus];
    bit [NCand-1:0] strip[NTaus];
    bit [NCand-1:0] iso[NTaus];
    bit found[NTaus];
    bit [EtaW-1:0] eta[NTaus];
    bit [PhiW-1:0] phi[NTaus];
    bit [31:0] id;
    bit [9:0] flags;
    bit [7:0] iso_rel;
    bit overflow;
    int reset_at;

    function new(string label, int id);
      this.label = label;
      this.id = id;
      flags = '0;
      iso_rel = `BRM_TAU_ISO_REL_DEFAULT;
      overflow = 1'b0;
      reset_at = -1;
      for (int c = 0; c < NCand; c++) begin
        pt[c] = '0;
        charge[c] = 1'b0;
      end
      for (int k = 0; k < NTaus; k++) begin
        prong[k] = '0;
        strip[k] = '0;
        iso[k]   = '0;
        found[k] = 1'b0;
        eta[k]   = '0;
        phi[k]   = '0;
      end
    endfunction

    // A found step with its seed
    function void seed(int k);
      int e;
      int p;
      e = $urandom_range(2047, 0) - 1024;
      p = $urandom_range(1439, 0) - 720;
      found[k] = 1'b1;
      eta[k] = e[EtaW-1:0];
      phi[k] = p[PhiW-1:0];
    endfunction

    // Constituent with a given pT and charge on a free position
    function void place(int k, int kind, int value, bit negative);
      int c;
      c = $urandom_range(NCand - 1, 0);
      pt[c] = value[PtW-1:0];
      charge[c] = negative;
      case (kind)
        0: prong[k][c] = 1'b1;
        1: strip[k][c] = 1'b1;
        default: iso[k][c] = 1'b1;
      endcase
    endfunction
  endclass

  // Record of one step from the spec rules
  typedef struct {
    bit found;
    longint pt;
    longint iso;
    int prongs;
    int strips;
    int charge;
  } record_t;

  function automatic record_t model_record(tau_event ev, int k);
    record_t r;
    int negative;
    r.found = ev.found[k];
    r.pt = 0;
    r.iso = 0;
    r.prongs = 0;
    r.strips = 0;
    negative = 0;
    for (int c = 0; c < NCand; c++) begin
      if (ev.prong[k][c]) begin
        r.pt += ev.pt[c];
        r.prongs++;
        if (ev.charge[c]) negative++;
      end
      if (ev.strip[k][c]) begin
        r.pt += ev.pt[c];
        r.strips++;
      end
      if (ev.iso[k][c]) r.iso += ev.pt[c];
    end
    r.charge = r.prongs - 2 * negative;
    return r;
  endfunction

  function automatic bit [63:0] model_word(tau_event ev, int k);
    record_t r;
    bit [63:0] word;
    longint pt_field;
    longint iso_field;
    int mode;
    int charge;
    int prongs;
    if (!ev.found[k] || ev.flags[`BRM_FLAG_ERROR]) return '0;
    r = model_record(ev, k);
    pt_field = r.pt / 64;
    iso_field = r.iso / 64;
    if (r.prongs == 1) mode = (r.strips == 0) ? 1 : 2;
    else if (r.prongs == 2) mode = 3;
    else if (r.prongs == 3) mode = (r.strips == 0) ? 4 : 5;
    else mode = 0;
    prongs = (r.prongs > 15) ? 15 : r.prongs;
    charge = (r.charge > 7) ? 7 : (r.charge < -8) ? -8 : r.charge;
    word = '0;
    word[15:0] = (pt_field > 65535) ? 16'hffff : pt_field[15:0];
    word[26:16] = ev.eta[k];
    word[37:27] = ev.phi[k];
    word[40:38] = mode[2:0];
    word[44:41] = prongs[3:0];
    word[48:45] = charge[3:0];
    word[61:49] = (iso_field > 8191) ? 13'h1fff : iso_field[12:0];
    word[62] = (256 * r.iso) <= (longint'(ev.iso_rel) * r.pt);
    word[63] = pt_field > 65535;
    return word;
  endfunction

  function automatic bit [47:0] model_user(tau_event ev);
    bit overflow;
    overflow = ev.overflow && !ev.flags[`BRM_FLAG_ERROR];
    return {5'b0, overflow, ev.flags, ev.id};
  endfunction

  // Event list and reset windows
  tau_event events[$];
  int reset_first[$];
  int reset_length[$];
  int next_id = 1000;
  int last_j = 0;

  function automatic tau_event new_event(string label, int gap);
    tau_event ev;
    ev = new(label, next_id);
    next_id += 6;
    last_j += Spacing + gap;
    ev.j = last_j;
    events.push_back(ev);
    return ev;
  endfunction

  // Random event: spectra, mask densities and charges vary per event
  function automatic void fill_random(tau_event ev);
    int n_found;
    int scale;
    int negative_share;
    scale = $urandom_range(3, 0);
    negative_share = $urandom_range(4, 0) * 25;
    for (int c = 0; c < NCand; c++) begin
      case (scale)
        0: ev.pt[c] = 20'($urandom_range(4095, 0));
        1: ev.pt[c] = 20'($urandom_range(65535, 0));
        2: ev.pt[c] = 20'($urandom_range(PtMax, 0));
        default: ev.pt[c] = 20'(PtMax - $urandom_range(255, 0));
      endcase
      if ($urandom_range(9, 0) == 0) ev.pt[c] = '0;
      ev.charge[c] = $urandom_range(99, 0) < negative_share;
    end
    n_found = ($urandom_range(2, 0) == 0) ? $urandom_range(NTaus, 0) : NTaus;
    for (int k = 0; k < n_found; k++) begin
      ev.seed(k);
      if ($urandom_range(3, 0) == 0) begin
        int density[3];
        for (int f = 0; f < 3; f++) begin
          case ($urandom_range(
              3, 0
          ))
            0: density[f] = 3;
            1: density[f] = 15;
            2: density[f] = 50;
            default: density[f] = 95;
          endcase
        end
        for (int c = 0; c < NCand; c++) begin
          ev.prong[k][c] = $urandom_range(99, 0) < density[0];
          ev.strip[k][c] = $urandom_range(99, 0) < density[1];
          ev.iso[k][c]   = $urandom_range(99, 0) < density[2];
        end
      end else begin
        repeat ($urandom_range(4, 1)) ev.prong[k][$urandom_range(NCand-1, 0)] = 1'b1;
        repeat ($urandom_range(4, 0)) ev.strip[k][$urandom_range(NCand-1, 0)] = 1'b1;
        repeat ($urandom_range(12, 0)) ev.iso[k][$urandom_range(NCand-1, 0)] = 1'b1;
      end

      // Prongs and strip photons differ in type, so they never share a
      // candidate, which keeps P within its 29 bits
      ev.strip[k] &= ~ev.prong[k];
    end
    case ($urandom_range(
        5, 0
    ))
      0: ev.iso_rel = 8'd0;
      1: ev.iso_rel = 8'd255;
      2: ev.iso_rel = `BRM_TAU_ISO_REL_DEFAULT;
      default: ev.iso_rel = 8'($urandom);
    endcase
    ev.overflow = $urandom_range(3, 0) == 0;
    if ($urandom_range(9, 0) == 0) ev.flags = 10'($urandom) & ~10'd1;
  endfunction

  // Flagged event. The cone sends no seeds for it, but half of these carry
  // seeds and masks anyway, so the null words come from the output unit.
  function automatic void make_flagged(tau_event ev, bit with_masks);
    fill_random(ev);
    ev.flags = 10'($urandom) | 10'd1;
    ev.overflow = 1'b1;
    if (!with_masks) begin
      for (int k = 0; k < NTaus; k++) begin
        ev.found[k] = 1'b0;
        ev.eta[k]   = '0;
        ev.phi[k]   = '0;
        ev.prong[k] = '0;
        ev.strip[k] = '0;
        ev.iso[k]   = '0;
      end
    end
  endfunction

  // Directed corners
  function automatic void make_isolation_corners(tau_event ev);
    // Three prongs of 4095.75 GeV and a 2343.75 GeV muon in the isolation
    // cone are isolated at TAU_ISO_REL 64 only on the full sum
    ev.iso_rel = 8'd64;
    ev.seed(0);
    for (int p = 0; p < 3; p++) begin
      ev.pt[10+100*p] = 20'd1_048_512;
      ev.prong[0][10+100*p] = 1'b1;
    end
    ev.pt[5] = 20'd600_000;
    ev.iso[0][5] = 1'b1;

    // The same with a 3125 GeV muon, not isolated
    ev.seed(1);
    for (int p = 0; p < 3; p++) ev.prong[1][10+100*p] = 1'b1;
    ev.pt[6] = 20'd800_000;
    ev.iso[1][6] = 1'b1;

    // 256 I equal to 64 P, and one above
    ev.seed(2);
    ev.pt[20] = 20'd4000;
    ev.prong[2][20] = 1'b1;
    ev.pt[21] = 20'd1000;
    ev.iso[2][21] = 1'b1;
    ev.seed(3);
    ev.prong[3][20] = 1'b1;
    ev.pt[22] = 20'd1001;
    ev.iso[3][22] = 1'b1;

    // pT field at 65535 unclamped, then the first clamped sum
    ev.seed(4);
    ev.pt[30] = 20'd1_048_575;
    ev.pt[31] = 20'd1_048_575;
    ev.pt[32] = 20'd1_048_575;
    ev.pt[33] = 20'd1_048_575;
    ev.prong[4][33:30] = 4'hf;
    ev.pt[160] = 20'd3;
    ev.strip[4][160] = 1'b1;
    ev.seed(5);
    ev.prong[5][33:30] = 4'hf;
    ev.pt[161] = 20'd4;
    ev.strip[5][161] = 1'b1;

    // Isolation field at 8191 unclamped, then the first clamped sum
    ev.seed(6);
    ev.prong[6][20] = 1'b1;
    ev.pt[200] = 20'd524_287;
    ev.iso[6][200] = 1'b1;
    ev.seed(7);
    ev.prong[7][20] = 1'b1;
    ev.pt[201] = 20'd524_288;
    ev.iso[7][201] = 1'b1;
  endfunction

  function automatic void make_modes(tau_event ev);
    int prongs[NTaus] = '{1, 1, 2, 2, 3, 3, 4, 0};
    int strips[NTaus] = '{0, 2, 0, 3, 0, 1, 0, 2};
    for (int c = 0; c < NCand; c++) ev.pt[c] = 20'($urandom_range(20_000, 1));
    for (int k = 0; k < NTaus; k++) begin
      ev.seed(k);
      for (int p = 0; p < prongs[k]; p++) ev.prong[k][k*30+p] = 1'b1;
      for (int s = 0; s < strips[k]; s++) ev.strip[k][150+k*10+s] = 1'b1;
    end
  endfunction

  function automatic void make_counts(tau_event ev);
    for (int c = 0; c < NCand; c++) ev.pt[c] = 20'($urandom_range(PtMax, 0));
    // 20 negative prongs, 16 positive, 15, charge 7 and -8 exactly
    ev.seed(0);
    for (int c = 0; c < 20; c++) begin
      ev.prong[0][c*14] = 1'b1;
      ev.charge[c*14]   = 1'b1;
    end
    ev.seed(1);
    for (int c = 0; c < 16; c++) ev.prong[1][c*14+1] = 1'b1;
    ev.seed(2);
    for (int c = 0; c < 15; c++) ev.prong[2][c*14+1] = 1'b1;
    ev.seed(3);
    for (int c = 0; c < 7; c++) ev.prong[3][c*14+1] = 1'b1;
    ev.seed(4);
    for (int c = 0; c < 8; c++) ev.prong[4][c*14] = 1'b1;
    // Every candidate at full pT in every mask
    ev.seed(5);
    for (int c = 0; c < NCand; c++) ev.pt[c] = PtMax;
    ev.prong[5] = '1;
    ev.iso[5]   = '1;
    ev.seed(6);
    ev.iso[6] = '1;
    ev.prong[6][287] = 1'b1;
    ev.seed(7);
    ev.strip[7][143:0] = '1;
    ev.prong[7][144] = 1'b1;
    ev.iso_rel = 8'd255;
    ev.overflow = 1'b1;
  endfunction

  // Expected activity by cycle. Records and beats carry their event, and
  // beats their word and TUSER. The beat slots of an event after its reset
  // must stay empty.
  tau_event expect_rec_event[int];
  tau_event expect_beat_event[int];
  tau_event cut_slot[int];
  bit [63:0] expect_word[int];
  bit [47:0] expect_user[int];
  bit expect_last[int];
  bit expect_overflow[int];

  function automatic bit in_reset(int cycle);
    for (int r = 0; r < reset_first.size(); r++) begin
      if (cycle >= reset_first[r] && cycle < reset_first[r] + reset_length[r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A reset first asserted in cycle X cuts an event that still has mask
  // beats or tau beats to come. Its record and beats up to cycle X, which
  // the output registers still hold, must be exact, and none of its later
  // beats may leave.
  function automatic void plan_expectations();
    foreach (events[e]) begin
      tau_event ev;
      int cut;
      ev  = events[e];
      cut = -1;
      for (int r = 0; r < reset_first.size(); r++) begin
        if (reset_first[r] + reset_length[r] > ev.j + TMask && reset_first[r] <= ev.j + TOutLast &&
            (cut < 0 || reset_first[r] < cut))
          cut = reset_first[r];
      end
      ev.reset_at = cut;
      if (cut < 0 || cut >= ev.j + TRecord) expect_rec_event[ev.j+TRecord] = ev;
      for (int t = 0; t < NTaus; t++) begin
        int c;
        c = ev.j + TOutFirst + t;
        if (cut >= 0 && c > cut) begin
          cut_slot[c] = ev;
          continue;
        end
        expect_beat_event[c] = ev;
        expect_word[c] = model_word(ev, t);
        expect_user[c] = model_user(ev);
        expect_last[c] = t == NTaus - 1;
        expect_overflow[c] = (t == 0) && expect_user[c][42];
      end
    end
  endfunction

  // Stimulus of cycle c. An event cut by a reset sends nothing from the
  // reset on, as the cone and the capture are reset with it.
  function automatic tau_event event_at(int c, int first, int last);
    foreach (events[e]) begin
      tau_event ev;
      ev = events[e];
      if (c - ev.j >= first && c - ev.j <= last && (ev.reset_at < 0 || c < ev.reset_at)) return ev;
    end
    return null;
  endfunction

  task automatic drive(int c);
    tau_event ev;
    int offset;
    logic [NCand*PtW-1:0] bank_pt;
    logic [NCand-1:0] bank_charge;
    rst_n <= !in_reset(c);

    ev = event_at(c, TFrozenFirst, TFrozenLast);
    for (int p = 0; p < NCand; p++) begin
      bank_pt[p*PtW+:PtW] = (ev != null) ? ev.pt[p] : 20'($urandom);
      bank_charge[p] = (ev != null) ? ev.charge[p] : 1'($urandom);
    end
    s_bank_pt <= bank_pt;
    s_bank_charge <= bank_charge;

    s_mask_valid <= 1'b0;
    s_mask_half <= 1'($urandom);
    s_mask_step <= 3'($urandom);
    s_mask_prong <= Half'({5{32'($urandom)}});
    s_mask_strip <= Half'({5{32'($urandom)}});
    s_mask_iso <= Half'({5{32'($urandom)}});
    s_step_found <= 1'($urandom);
    s_step_eta <= 11'($urandom);
    s_step_phi <= 11'($urandom);
    ev = event_at(c, TMask, TMask + StepCycles * (NTaus - 1) + 1);
    if (ev != null) begin
      offset = c - ev.j - TMask;
      if (offset % StepCycles < 2) begin
        int k;
        int h;
        k = offset / StepCycles;
        h = offset % StepCycles;
        s_mask_valid <= 1'b1;
        s_mask_half  <= h[0];
        s_mask_step  <= k[2:0];
        s_mask_prong <= ev.prong[k][h*Half+:Half];
        s_mask_strip <= ev.strip[k][h*Half+:Half];
        s_mask_iso   <= ev.iso[k][h*Half+:Half];
        s_step_found <= ev.found[k];
        s_step_eta   <= ev.eta[k];
        s_step_phi   <= ev.phi[k];
      end
    end

    ev = event_at(c, TDone, TDone);
    s_done <= ev != null;
    s_done_id <= (ev != null) ? ev.id : 32'($urandom);
    s_done_flags <= (ev != null) ? ev.flags : 10'($urandom);
    s_done_iso_rel <= (ev != null) ? ev.iso_rel : 8'($urandom);
    s_done_overflow <= (ev != null) ? ev.overflow : 1'($urandom);

    // Stray beats and done pulses while in reset must leave no trace
    if (in_reset(c) && c > 8 && $urandom_range(3, 0) == 0) begin
      s_mask_valid <= 1'b1;
      s_done <= 1'($urandom);
    end
  endtask

  // Checks of cycle c
  int errors = 0;
  int words_checked = 0;
  int records_checked = 0;
  int isolated_words = 0;
  int clamped_words = 0;
  int null_words = 0;
  int beats_before_reset = 0;
  int slots_after_reset = 0;
  bit stop_on_error = 1'b0;

  task automatic fail(int c, string what);
    errors++;
    $display("ERROR cycle %0d: %s", c, what);
    if (stop_on_error) $fatal(1, "stopped at the first error");
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic check_records(int c, tau_event ev);
    for (int k = 0; k < NTaus; k++) begin
      record_t r;
      r = model_record(ev, k);
      if (rec_found[k] !== r.found || rec_eta[k*EtaW+:EtaW] !== ev.eta[k] ||
          rec_phi[k*PhiW+:PhiW] !== ev.phi[k] ||
          longint'(rec_pt[k*SumW+:SumW]) != r.pt || longint'(rec_iso[k*SumW+:SumW]) != r.iso ||
          int'(rec_prongs[k*CountW+:CountW]) != r.prongs ||
          int'(rec_strips[k*CountW+:CountW]) != r.strips ||
          int'($signed(
              rec_charge[k*ChargeW+:ChargeW]
          )) != r.charge)
        fail(c, $sformatf(
             "%s id %0d record %0d: found %b P %0d I %0d n %0d m %0d Q %0d, expected %b %0d %0d %0d %0d %0d",
             ev.label,
             ev.id,
             k,
             rec_found[k],
             rec_pt[k*SumW+:SumW],
             rec_iso[k*SumW+:SumW],
             rec_prongs[k*CountW+:CountW],
             rec_strips[k*CountW+:CountW],
             int'($signed(
                 rec_charge[k*ChargeW+:ChargeW]
             )),
             r.found,
             r.pt,
             r.iso,
             r.prongs,
             r.strips,
             r.charge
             ));
    end
    if (rec_id !== ev.id || rec_flags !== ev.flags || rec_iso_rel !== ev.iso_rel ||
        rec_overflow !== ev.overflow)
      fail(c, $sformatf("%s id %0d context", ev.label, ev.id));
    records_checked++;
  endtask

  task automatic check(int c);
    if (rec_valid === 1'b1) begin
      if (!expect_rec_event.exists(c)) fail(c, "m_rec_valid with no event due");
      else check_records(c, expect_rec_event[c]);
    end else if (rec_valid !== 1'b0 || expect_rec_event.exists(c)) begin
      fail(c, $sformatf("m_rec_valid %b", rec_valid));
    end

    if (cut_slot.exists(c)) begin
      if (tvalid !== 1'b0)
        fail(c, $sformatf("%s id %0d cut by the reset at cycle %0d: TVALID %b after the reset", cut_slot[c].label,
                          cut_slot[c].id, cut_slot[c].reset_at, tvalid));
      slots_after_reset++;
    end

    if (tvalid === 1'b1) begin
      if (!expect_beat_event.exists(c)) begin
        if (!cut_slot.exists(c)) fail(c, "tau beat with no event due");
      end else if (tdata !== expect_word[c] || tuser !== expect_user[c] || tlast !== expect_last[c] ||
                   ev_overflow !== expect_overflow[c]) begin
        fail(c, $sformatf(
             "%s id %0d beat %0d: data %h user %h last %b overflow %b, expected %h %h %b %b",
             expect_beat_event[c].label,
             expect_beat_event[c].id,
             c - expect_beat_event[c].j - TOutFirst,
             tdata,
             tuser,
             tlast,
             ev_overflow,
             expect_word[c],
             expect_user[c],
             expect_last[c],
             expect_overflow[c]
             ));
      end else begin
        words_checked++;
        if (expect_beat_event[c].reset_at >= 0) beats_before_reset++;
        if (tdata == '0) null_words++;
        if (tdata[62]) isolated_words++;
        if (tdata[63] || (&tdata[61:49])) clamped_words++;
      end
    end else begin
      if (tvalid !== 1'b0 || expect_beat_event.exists(c)) fail(c, $sformatf("TVALID %b", tvalid));
      if (tdata !== '0 || tuser !== '0 || tlast !== 1'b0 || ev_overflow !== 1'b0) fail(c, "idle outputs not zero");
    end
  endtask

  int cycle = 0;

  initial begin
    tau_event ev;
    int end_cycle;
    int cut_event;
    void'($urandom(Seed));
    stop_on_error = $test$plusargs("stop_on_error");

    // Directed events first, then random traffic with two resets
    last_j = 20 - Spacing;
    ev = new_event("isolation corners", 0);
    make_isolation_corners(ev);
    ev = new_event("decay modes", 0);
    make_modes(ev);
    ev = new_event("counts", 0);
    make_counts(ev);
    ev = new_event("flagged with masks", 0);
    make_flagged(ev, 1'b1);
    ev = new_event("flagged", 0);
    make_flagged(ev, 1'b0);
    for (int e = 0; e < RandomEvents; e++) begin
      ev = new_event("random", ($urandom_range(2, 0) == 0) ? $urandom_range(30, 1) : 0);
      if ($urandom_range(15, 0) == 0) make_flagged(ev, 1'($urandom));
      else fill_random(ev);

      // A long reset in the middle of the beats, released in the cycle
      // before the first mask beat of an event two slots on
      if (e == 80) begin
        cut_event = ev.j;
        reset_first.push_back(ev.j + TOutFirst + 3);
        reset_length.push_back(2 * Spacing - TOutFirst - 3 + TMask);
        ev = new_event("random", 0);
        fill_random(ev);
        ev = new_event("after reset", 0);
        fill_random(ev);
      end

      // A short reset between the mask beats of a step
      if (e == 160) begin
        reset_first.push_back(ev.j + TMask + 3 * StepCycles + 1);
        reset_length.push_back(2);
      end

      // One-cycle resets on tau beats 0, 5 and 7, so the beats after the
      // release must stay empty. The next event follows at once, and the
      // reset comes just before its first mask beat or cuts its steps.
      if (e == 200 || e == 220 || e == 240) begin
        reset_first.push_back(ev.j + TOutFirst + ((e == 200) ? 0 : (e == 220) ? 5 : 7));
        reset_length.push_back(1);
        ev = new_event("next to a reset", 0);
        fill_random(ev);
      end
    end
    reset_first.push_back(0);
    reset_length.push_back(6);
    plan_expectations();
    end_cycle = last_j + TOutLast + 10;

    while (cycle < end_cycle) begin
      @(negedge clk);
      if (cycle > 0) check(cycle);
      drive(cycle);
      @(posedge clk);
      cycle++;
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (isolated_words == 0 || isolated_words == words_checked)
      $fatal(1, "isolation never varied (%0d isolated words)", isolated_words);
    if (beats_before_reset == 0 || slots_after_reset == 0)
      $fatal(1, "resets cut no beats (%0d beats before a reset, %0d slots after it)", beats_before_reset,
             slots_after_reset);
    $display(
        "TEST PASSED %0d events, %0d records, %0d words (%0d null, %0d isolated, %0d clamped), %0d beats of cut events before their reset, %0d empty slots after it",
        events.size(), records_checked, words_checked, null_words, isolated_words, clamped_words,
        beats_before_reset, slots_after_reset);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog at cycle %0d", cycle);
  end

endmodule
`default_nettype wire
