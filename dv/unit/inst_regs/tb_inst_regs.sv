`default_nettype none
// Unit test of brm_inst_regs against a cycle model of the register map
`include "brm_defs.vh"

module tb_inst_regs;

  localparam int CFG_W = `BRM_CFG_W;
  localparam int N_LINKS = `BRM_N_LINKS;
  localparam int N_LINK_CNT = 3 * `BRM_N_LINKS;
  localparam int N_DROP_CNT = 3 * `BRM_N_REGIONS;
  localparam int DROP_W = `BRM_DROP_W;
  localparam int LATE_W = `BRM_LATE_W;
  localparam int N_RES = `BRM_N_RES;
  localparam int N_DZ = 4;
  localparam int N_BANDS = 3;
  localparam int N_WT = 32;
  localparam int DRAIN = `BRM_COMMIT_DRAIN;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;
  localparam int WATCHDOG = 200000;

  // Field widths of the configuration registers
  localparam int CONE_BITS = 20;
  localparam int EP_BITS = 16;
  localparam int RES_BITS = 14;
  localparam int DZ_BITS = 10;
  localparam int PU_BITS = 20;
  localparam int WT_BITS = 16;
  localparam int SEED_BITS = 20;
  localparam int JET_CONE_BITS = 16;
  localparam int JET_CFG_W = `BRM_JET_CFG_W;

  // Defaults of the vertex cuts and the weight function
  localparam int DZ_DEFAULT[N_DZ] = '{12, 14, 16, 20};
  localparam int R0_DEFAULT = 4728;
  localparam int RMIN_DEFAULT = 5;
  localparam int SEED_DEFAULT = 1280;
  localparam int JET_CONE_DEFAULT = 8403;
  localparam real WT_MEDIAN = 5.9;
  localparam real WT_RMS[3] = '{4.0, 4.5, 4.1};

  // Tau registers TAU_SEED, TAU_CONE, TAU_STRIP and TAU_ISO_REL, with their
  // field masks and reset values
  localparam logic [11:0] A_TAU_SEED = 12'h188;
  localparam int N_TAU_REGS = 4;
  localparam int TAU_CFG_W = `BRM_TAU_CFG_W;
  localparam logic [31:0] TAU_MASK[N_TAU_REGS] = '{
      32'h000F_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_00FF
  };
  localparam logic [31:0] TAU_DEFAULT[N_TAU_REGS] = '{
      32'd1280,
      {16'd8403, 16'd525},
      {16'd0, 8'd22, 8'd5},
      32'd64
  };

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                         rst_n;
  logic                         presetn;
  wire                          cfg_rst_n = rst_n | presetn;
  logic                         link_reset_alone = 1'b0;
  wire                          link_rst_n = rst_n && !link_reset_alone;
  logic                         reg_wr;
  logic                         reg_rd;
  logic [                 11:0] reg_addr;
  logic [                 31:0] reg_wdata;
  logic [                  3:0] reg_strb;
  wire  [                 31:0] reg_rdata;
  logic                         commit_req;
  wire                          commit_ack;
  logic                         cnt_clear;
  wire                          epoch;
  wire  [            CFG_W-1:0] bank0;
  wire  [            CFG_W-1:0] bank1;
  wire  [        JET_CFG_W-1:0] jet0;
  wire  [        JET_CFG_W-1:0] jet1;
  wire  [        TAU_CFG_W-1:0] tau0;
  wire  [        TAU_CFG_W-1:0] tau1;
  logic                         ev_event;
  logic                         ev_flagged;
  logic                         ev_overrun;
  logic                         ev_link_valid;
  logic [          N_LINKS-1:0] ev_link_crc;
  logic [          N_LINKS-1:0] ev_link_framing;
  logic [          N_LINKS-1:0] ev_link_id;
  logic                         ev_drops_valid;
  logic [N_DROP_CNT*DROP_W-1:0] ev_drops;
  logic [N_DROP_CNT*LATE_W-1:0] ev_late_drops;

  brm_inst_regs dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_rst_n     (link_rst_n),
      .presetn        (presetn),
      .cfg_rst_n      (cfg_rst_n),
      .s_reg_wr       (reg_wr),
      .s_reg_rd       (reg_rd),
      .s_reg_addr     (reg_addr),
      .s_reg_wdata    (reg_wdata),
      .s_reg_strb     (reg_strb),
      .m_reg_rdata    (reg_rdata),
      .cfg_commit_req (commit_req),
      .m_commit_ack   (commit_ack),
      .cnt_clear      (cnt_clear),
      .cfg_epoch      (epoch),
      .cfg_bank0      (bank0),
      .cfg_bank1      (bank1),
      .cfg_jet0       (jet0),
      .cfg_jet1       (jet1),
      .cfg_tau0       (tau0),
      .cfg_tau1       (tau1),
      .ev_event       (ev_event),
      .ev_flagged     (ev_flagged),
      .ev_overrun     (ev_overrun),
      .ev_link_valid  (ev_link_valid),
      .ev_link_crc    (ev_link_crc),
      .ev_link_framing(ev_link_framing),
      .ev_link_id     (ev_link_id),
      .ev_drops_valid (ev_drops_valid),
      .ev_drops       (ev_drops),
      .ev_late_drops  (ev_late_drops)
  );

  // Model state
  logic   [CFG_W-1:0] shadow_bank;
  logic   [CFG_W-1:0] default_bank;
  logic   [CFG_W-1:0] model_bank     [         2];
  logic               model_epoch;
  logic               model_ack;
  longint             drain_free;
  longint             cycle;
  longint             model_events;
  longint             model_flagged;
  longint             model_overruns;
  longint             model_link     [N_LINK_CNT];
  longint             model_drop     [N_DROP_CNT];
  int                 reads;
  int                 writes;
  int                 link_resets;
  int                 copies;
  longint             last_copy;
  longint             copy_gap;

  // Tau model
  logic   [     31:0] tau_shadow     [N_TAU_REGS];
  logic   [     31:0] tau_bank       [         2] [N_TAU_REGS];

  function automatic int tau_index(logic [11:0] a);
    for (int r = 0; r < N_TAU_REGS; r++) if (a == A_TAU_SEED + 12'(4 * r)) return r;
    return -1;
  endfunction

  // Exported tau configuration, {TAU_ISO_REL, TAU_STRIP_PHI, TAU_STRIP_ETA,
  // TAU_ISO, TAU_SIGNAL, TAU_SEED}
  function automatic logic [TAU_CFG_W-1:0] tau_word(logic [31:0] regs[N_TAU_REGS]);
    return {
      regs[3][7:0], regs[2][15:8], regs[2][7:0], regs[1][31:16], regs[1][15:0], regs[0][19:0]
    };
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strb,
                                        int bits);
    logic [31:0] r = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) r[8*b+:8] = data[8*b+:8];
    return r & 32'((64'd1 << bits) - 1);
  endfunction

  // The configuration helpers are kept out of line, because the tasks that call
  // them are inlined at every call site and the bank image is 1992 bits wide.

  // Bank position and width of the configuration register at a byte address, width 0 if none
  function automatic int cfg_field(logic [11:0] a, output int lsb);
    /*verilator no_inline_task*/
    lsb = 0;
    if (a[1:0] != 0) return 0;
    if (a == 12'h100) return CONE_BITS;
    if (a == 12'h104) begin
      lsb = 20;
      return CONE_BITS;
    end
    if (a == 12'h108) begin
      lsb = 40;
      return EP_BITS;
    end
    if (a >= 12'h110 && a <= 12'h11C) begin
      lsb = `BRM_CFG_DZ_LSB + DZ_BITS * ((a - 12'h110) / 4);
      return DZ_BITS;
    end
    if (a == 12'h120) begin
      lsb = 320;
      return PU_BITS;
    end
    if (a == 12'h124) begin
      lsb = 340;
      return PU_BITS;
    end
    if (a >= 12'h130 && a <= 12'h138) begin
      lsb = `BRM_CFG_ALPHA0_LSB + PU_BITS * ((a - 12'h130) / 4);
      return PU_BITS;
    end
    if (a >= 12'h140 && a <= 12'h17C) begin
      lsb = `BRM_CFG_RES_LSB + RES_BITS * ((a - 12'h140) / 4);
      return RES_BITS;
    end
    if (a == 12'h180) begin
      lsb = `BRM_CFG_JET_LSB;
      return SEED_BITS;
    end
    if (a == 12'h184) begin
      lsb = `BRM_CFG_JET_LSB + SEED_BITS;
      return JET_CONE_BITS;
    end
    if (a >= 12'h200 && a <= 12'h37C) begin
      lsb = `BRM_CFG_WT_LSB + WT_BITS * ((a - 12'h200) / 4);
      return WT_BITS;
    end
    return 0;
  endfunction

  function automatic logic [31:0] field_of(logic [CFG_W-1:0] bank, logic [11:0] a);
    /*verilator no_inline_task*/
    int               lsb;
    int               width;
    logic [CFG_W-1:0] shifted;
    width   = cfg_field(a, lsb);
    shifted = bank >> lsb;
    return shifted[31:0] & 32'((64'd1 << width) - 1);
  endfunction

  function automatic logic [CFG_W-1:0] with_field(logic [CFG_W-1:0] bank, logic [11:0] a,
                                                  logic [31:0] value);
    /*verilator no_inline_task*/
    int               lsb;
    int               width;
    logic [CFG_W-1:0] mask;
    width = cfg_field(a, lsb);
    mask  = ((CFG_W'(1) << width) - 1) << lsb;
    return (bank & ~mask) | ((CFG_W'(value) << lsb) & mask);
  endfunction

  // Weight function of the default tables, with erf from its power series
  function automatic real erf(real x);
    /*verilator no_inline_task*/
    real term = x;
    real sum = x;
    for (int n = 1; n < 200; n++) begin
      term = -term * x * x / n;
      sum += term / (2 * n + 1);
    end
    return 2.0 / $sqrt(3.14159265358979323846) * sum;
  endfunction

  // Reset values of the register map
  function automatic logic [CFG_W-1:0] make_default_bank();
    /*verilator no_inline_task*/
    logic [CFG_W-1:0] v = '0;
    real              c = $ln((720.0 / 3.14159265358979323846) ** 2 / 16.0);
    int               alpha0 = int'((WT_MEDIAN - c) * 16384.0);
    v = with_field(v, 12'h100, 529);
    v = with_field(v, 12'h104, 2116);
    v = with_field(v, 12'h108, 32'h2008);
    for (int n = 0; n < N_RES; n++) v = with_field(v, 12'h140 + 12'(4 * n), 8 + 4 * n);
    for (int n = 0; n < N_DZ; n++) v = with_field(v, 12'h110 + 12'(4 * n), DZ_DEFAULT[n]);
    v = with_field(v, 12'h120, R0_DEFAULT);
    v = with_field(v, 12'h124, RMIN_DEFAULT);
    v = with_field(v, 12'h180, SEED_DEFAULT);
    v = with_field(v, 12'h184, JET_CONE_DEFAULT);
    for (int b = 0; b < N_BANDS; b++) begin
      v = with_field(v, 12'h130 + 12'(4 * b), 32'(alpha0));
      for (int t = 0; t < N_WT; t++)
      v = with_field(
          v,
          12'h200 + 12'(128 * b + 4 * t),
          32'(int'(32768.0 * erf(
              (t / 2.0) / (WT_RMS[b] * $sqrt(2.0)))))
      );
    end
    return v;
  endfunction

  function automatic logic [CFG_W-1:0] shadow_vec();
    return shadow_bank;
  endfunction

  function automatic logic [CFG_W-1:0] default_vec();
    return default_bank;
  endfunction

  task automatic shadow_defaults();
    shadow_bank = default_bank;
    tau_shadow  = TAU_DEFAULT;
  endtask

  // Jet configuration word of a bank, {JET_CONE, JET_SEED}
  function automatic logic [JET_CFG_W-1:0] jet_word(logic [CFG_W-1:0] bank);
    /*verilator no_inline_task*/
    logic [31:0] seed = field_of(bank, 12'h180);
    logic [31:0] cone = field_of(bank, 12'h184);
    return {cone[JET_CONE_BITS-1:0], seed[SEED_BITS-1:0]};
  endfunction

  function automatic logic [31:0] config_read(logic [11:0] a);
    if (tau_index(a) >= 0) return tau_shadow[tau_index(a)];
    return field_of(shadow_bank, a);
  endfunction

  task automatic config_write(logic [11:0] a, logic [31:0] d, logic [3:0] s);
    int lsb;
    int width = cfg_field(a, lsb);
    if (width != 0)
      shadow_bank = with_field(shadow_bank, a, merge(field_of(shadow_bank, a), d, s, width));
    if (tau_index(a) >= 0)
      tau_shadow[tau_index(a)] = merge(tau_shadow[tau_index(a)], d, s, 32) & TAU_MASK[tau_index(a)];
  endtask

  // Any word of the configuration space 0x100 to 0x3FC, mapped or not
  function automatic logic [11:0] random_config_addr();
    case ($urandom % 4)
      0: return 12'h100 + 12'(4 * ($urandom % 16));
      1: return 12'h100 + 12'(4 * ($urandom % 64));
      default: return 12'h200 + 12'(4 * ($urandom % 128));
    endcase
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] a);
    int word = a[7:2];
    case (a[11:8])
      4'h1, 4'h2, 4'h3: return config_read(a);
      4'h8: begin
        if (word == 0) return 32'(model_events);
        if (word == 1) return 32'(model_flagged);
        if (word == 2) return 32'(model_overruns);
        if (word == 3) return {30'd0, commit_req && !model_ack, model_epoch};
        return 0;
      end
      4'h9: return (word < N_LINK_CNT) ? 32'(model_link[word]) : 0;
      4'hA: return (word < N_DROP_CNT) ? 32'(model_drop[word]) : 0;
      default: return 0;
    endcase
  endfunction

  function automatic longint sat_add(longint value, longint add);
    return (value + add > COUNT_MAX) ? COUNT_MAX : value + add;
  endfunction

  // One clock edge: model the edge from the inputs now applied, then check
  task automatic step();
    logic                 read_now;
    logic [         31:0] read_expect;
    logic [    CFG_W-1:0] shadow_before;
    logic                 copy;
    logic [JET_CFG_W-1:0] jet_expect    [2];

    read_now = reg_rd;
    read_expect = model_read(reg_addr);
    shadow_before = shadow_vec();
    copy = presetn && commit_req && !model_ack && (cycle >= drain_free);

    // Both resets come from their own inputs, because cfg_rst_n is a wire and
    // still holds the previous cycle's value if a reset changed just now.
    if (!rst_n && !presetn) begin
      model_bank[0] = default_vec();
      model_bank[1] = default_vec();
      model_epoch   = 1'b0;
    end else if (copy) begin
      model_bank[!model_epoch] = shadow_before;
      model_epoch = !model_epoch;
    end
    if (!rst_n && !presetn) begin
      tau_bank[0] = TAU_DEFAULT;
      tau_bank[1] = TAU_DEFAULT;
    end else if (copy) begin
      tau_bank[model_epoch] = tau_shadow;
    end
    if (copy) begin
      copies++;
      copy_gap  = cycle - last_copy;
      last_copy = cycle;
    end

    if (!presetn || !commit_req) model_ack = 1'b0;
    else if (copy) model_ack = 1'b1;

    if (!rst_n) drain_free = cycle + 1;
    else if (copy) drain_free = cycle + DRAIN;

    // Read from its inputs, because the wire may not have settled yet
    if (!rst_n || link_reset_alone || cnt_clear) begin
      foreach (model_link[i]) model_link[i] = 0;
    end else if (ev_link_valid) begin
      for (int k = 0; k < N_LINKS; k++) begin
        model_link[3*k]   = sat_add(model_link[3*k], ev_link_crc[k]);
        model_link[3*k+1] = sat_add(model_link[3*k+1], ev_link_framing[k]);
        model_link[3*k+2] = sat_add(model_link[3*k+2], ev_link_id[k]);
      end
    end
    if (!rst_n || cnt_clear) begin
      model_events   = 0;
      model_flagged  = 0;
      model_overruns = 0;
      foreach (model_drop[i]) model_drop[i] = 0;
    end else begin
      model_events   = sat_add(model_events, ev_event);
      model_flagged  = sat_add(model_flagged, ev_flagged);
      model_overruns = sat_add(model_overruns, ev_overrun);
      for (int i = 0; i < N_DROP_CNT; i++) begin
        longint add = ev_late_drops[LATE_W*i+:LATE_W];
        if (ev_drops_valid) add += ev_drops[DROP_W*i+:DROP_W];
        model_drop[i] = sat_add(model_drop[i], add);
      end
    end

    if (!presetn) begin
      shadow_defaults();
    end else if (reg_wr && reg_addr[11:8] >= 4'h1 && reg_addr[11:8] <= 4'h3) begin
      writes++;
      config_write(reg_addr, reg_wdata, reg_strb);
    end

    cycle++;
    @(negedge clk);

    if (read_now) begin
      reads++;
      if (reg_rdata !== read_expect)
        $fatal(
            1,
            "cycle %0d read 0x%03h: expected 0x%08h, observed 0x%08h",
            cycle,
            reg_addr,
            read_expect,
            reg_rdata
        );
    end
    if (cfg_rst_n || !$isunknown(epoch)) begin
      if (epoch !== model_epoch || bank0 !== model_bank[0] || bank1 !== model_bank[1])
        $fatal(
            1,
            "cycle %0d active config: expected epoch %0d bank0 %h bank1 %h, observed %0d %h %h",
            cycle,
            model_epoch,
            model_bank[0],
            model_bank[1],
            epoch,
            bank0,
            bank1
        );
      jet_expect[0] = jet_word(model_bank[0]);
      jet_expect[1] = jet_word(model_bank[1]);
      if (jet0 !== jet_expect[0] || jet1 !== jet_expect[1])
        $fatal(
            1,
            "cycle %0d jet config: expected %h %h, observed %h %h",
            cycle,
            jet_expect[0],
            jet_expect[1],
            jet0,
            jet1
        );
      if (tau0 !== tau_word(tau_bank[0]) || tau1 !== tau_word(tau_bank[1]))
        $fatal(
            1,
            "cycle %0d tau config: expected %h %h, observed %h %h",
            cycle,
            tau_word(
                tau_bank[0]
            ),
            tau_word(
                tau_bank[1]
            ),
            tau0,
            tau1
        );
    end
    if (commit_ack !== (model_ack && commit_req))
      $fatal(
          1,
          "cycle %0d commit ack: req %0d expected %0d observed %0d",
          cycle,
          commit_req,
          model_ack && commit_req,
          commit_ack
      );

    reg_wr = 1'b0;
    reg_rd = 1'b0;
    cnt_clear = 1'b0;
    ev_event = 1'b0;
    ev_flagged = 1'b0;
    ev_overrun = 1'b0;
    ev_link_valid = 1'b0;
    ev_drops_valid = 1'b0;
    ev_late_drops = '0;
  endtask

  task automatic read_word(logic [11:0] a);
    reg_rd   = 1'b1;
    reg_addr = a;
    step();
  endtask

  task automatic write_word(logic [11:0] a, logic [31:0] d, logic [3:0] s);
    reg_wr    = 1'b1;
    reg_addr  = a;
    reg_wdata = d;
    reg_strb  = s;
    step();
  endtask

  task automatic read_all_config();
    for (int w = 0; w < 192; w++) read_word(12'h100 + 12'(4 * w));
  endtask

  task automatic idle(int n);
    repeat (n) step();
  endtask

  task automatic random_events();
    ev_event = ($urandom % 4) == 0;
    ev_flagged = ($urandom % 4) == 0;
    ev_overrun = ($urandom % 4) == 0;
    ev_link_valid = ($urandom % 3) == 0;
    ev_link_crc = 21'($urandom);
    ev_link_framing = 21'($urandom);
    ev_link_id = 21'($urandom);
    ev_drops_valid = ($urandom % 3) == 0;

    // Every draw goes to a narrow variable first. Verilator 5.052 calls $urandom
    // twice for a field of a wide vector that crosses a 32-bit word, and once for
    // equal conditions of an unrolled loop, so the stimulus would follow unrolling.
    for (int i = 0; i < N_DROP_CNT; i++) begin
      int unsigned pick;
      logic [DROP_W-1:0] drop;
      pick = $urandom;
      drop = (pick % 4 == 0) ? 9'($urandom) : 9'($urandom % 3);
      ev_drops[DROP_W*i+:DROP_W] = drop;
    end
    for (int i = 0; i < N_DROP_CNT; i++) begin
      int unsigned pick;
      logic [LATE_W-1:0] late;
      pick = $urandom;
      late = (pick % 5 == 0) ? LATE_W'($urandom % 5) : '0;
      ev_late_drops[LATE_W*i+:LATE_W] = late;
    end
  endtask

  // Wait for the acknowledge and drop the request one cycle later, as brm_csr does
  task automatic commit_and_wait(output longint wait_cycles);
    longint start = cycle;
    commit_req = 1'b1;
    while (!commit_ack) step();
    wait_cycles = cycle - start;
    step();
    commit_req = 1'b0;
    step();
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  longint wait_cycles;
  longint first_copy;
  logic [CFG_W-1:0] bank_saved;
  logic [TAU_CFG_W-1:0] tau_saved;

  initial begin
    void'($urandom(32'd4242));
    {reg_wr, reg_rd, cnt_clear, commit_req} = '0;
    {ev_event, ev_flagged, ev_overrun, ev_link_valid, ev_drops_valid} = '0;
    {ev_link_crc, ev_link_framing, ev_link_id} = '0;
    ev_drops = '0;
    ev_late_drops = '0;
    reg_addr = '0;
    reg_wdata = '0;
    reg_strb = '0;
    reads = 0;
    link_resets = 0;
    writes = 0;
    copies = 0;
    cycle = 0;
    last_copy = 0;
    copy_gap = 0;
    drain_free = 0;
    model_ack = 0;
    model_epoch = 0;
    model_events = 0;
    model_flagged = 0;
    model_overruns = 0;
    foreach (model_link[i]) model_link[i] = 0;
    foreach (model_drop[i]) model_drop[i] = 0;
    default_bank = make_default_bank();
    shadow_defaults();
    model_bank[0] = 'x;
    model_bank[1] = 'x;

    // Both resets together load the defaults
    rst_n = 1'b0;
    presetn = 1'b0;
    @(negedge clk);
    idle(3);

    // First cycle after reset: read a default and count an event
    rst_n = 1'b1;
    presetn = 1'b1;
    ev_event = 1'b1;
    read_word(12'h100);
    read_word(12'h800);
    read_word(12'h80C);
    read_all_config();

    // Configuration writes with byte strobes
    for (int i = 0; i < 400; i++) begin
      int w;
      w = ($urandom % 4 == 0) ? ($urandom % 64) :
          (($urandom % 2) ? ($urandom % 3) : 16 + $urandom % 16);
      write_word(12'h100 + 12'(4 * w), $urandom, 4'($urandom));
      if (i % 7 == 0) read_word(12'h100 + 12'(4 * w));
    end
    read_all_config();

    // Vertex cuts and pile-up registers: every word once with all strobes, then at random
    for (int w = 0; w < 192; w++) begin
      write_word(12'h100 + 12'(4 * w), $urandom, 4'hF);
      read_word(12'h100 + 12'(4 * w));
    end
    for (int i = 0; i < 1000; i++) begin
      logic [11:0] a;
      a = random_config_addr();
      write_word(a, $urandom, 4'($urandom));
      if (i % 3 == 0) read_word(a);
    end
    read_all_config();

    // Late drops and a close report in the same cycle add up
    ev_drops_valid = 1'b1;
    ev_drops = '0;
    ev_drops[DROP_W*11+:DROP_W] = 9'd7;
    ev_late_drops[LATE_W*11+:LATE_W] = 3'd4;
    ev_late_drops[LATE_W*53+:LATE_W] = 3'd2;
    step();
    read_word(12'hA2C);
    read_word(12'hAD4);

    // First commit acknowledges at once, the second waits for the drain
    commit_and_wait(wait_cycles);
    if (wait_cycles != 1)
      $fatal(1, "first commit: expected ack after 1 cycle, took %0d", wait_cycles);
    first_copy = last_copy;
    write_word(12'h140, 32'h1234, 4'hF);
    commit_req = 1'b1;
    step();
    read_word(12'h80C);
    if (reg_rdata[1] !== 1'b1) $fatal(1, "STATUS pending not set while draining");
    while (!commit_ack) step();
    if (last_copy - first_copy != DRAIN)
      $fatal(1, "drain: copies %0d cycles apart, expected %0d", last_copy - first_copy, DRAIN);
    step();
    commit_req = 1'b0;
    step();

    // rst_n during the drain clears it, and the banks survive rst_n
    write_word(12'h104, 32'h777, 4'h3);
    commit_req = 1'b1;
    idle(50);
    if (commit_ack) $fatal(1, "commit acknowledged during the drain");
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    while (!commit_ack) step();
    if (cycle - first_copy > DRAIN + 60) $fatal(1, "rst_n did not clear the drain");
    step();
    commit_req = 1'b0;
    step();

    // An instance held in reset acknowledges at once
    write_word(12'h108, 32'h3311, 4'h1);
    rst_n = 1'b0;
    commit_and_wait(wait_cycles);
    if (wait_cycles != 1) $fatal(1, "commit in reset: ack after %0d cycles", wait_cycles);
    rst_n = 1'b1;
    idle(2);

    // presetn alone resets the shadow and keeps the active banks
    bank_saved = epoch ? bank1 : bank0;
    presetn = 1'b0;
    idle(3);
    presetn = 1'b1;
    read_word(12'h100);
    read_all_config();
    if ((epoch ? bank1 : bank0) !== bank_saved) $fatal(1, "presetn changed the active bank");

    // presetn with a commit pending in the drain abandons it
    idle(DRAIN);
    commit_and_wait(wait_cycles);
    write_word(12'h100, 32'hABCDE, 4'hF);
    commit_req = 1'b1;
    idle(10);
    commit_req = 1'b0;
    presetn = 1'b0;
    idle(2);
    presetn = 1'b1;
    idle(DRAIN);
    read_word(12'h80C);

    // Counter saturation, then clear
    dut.u_events.count_reg = 32'hFFFF_FFFD;
    model_events = 64'hFFFF_FFFD;
    dut.g_drop[7].u_count.count_reg = 32'hFFFF_FF00;
    model_drop[7] = 64'hFFFF_FF00;
    dut.g_link[20].g_kind[2].u_count.count_reg = 32'hFFFF_FFFF;
    model_link[62] = COUNT_MAX;
    for (int i = 0; i < 6; i++) begin
      ev_event = 1'b1;
      ev_drops_valid = 1'b1;
      ev_drops = '0;
      ev_drops[DROP_W*7+:DROP_W] = 9'd200;
      ev_link_valid = 1'b1;
      ev_link_id = '1;
      read_word(12'h800);
    end
    read_word(12'hA1C);
    read_word(12'h9F8);
    if (model_events != COUNT_MAX || model_drop[7] != COUNT_MAX)
      $fatal(1, "saturation not reached");
    cnt_clear = 1'b1;
    ev_event  = 1'b1;
    step();
    read_word(12'h800);
    read_word(12'hA1C);

    // Jet registers: field widths, byte strobes, then a commit into the other
    // bank while the active one keeps its jet word
    write_word(12'h180, 32'hFFFF_FFFF, 4'hF);
    read_word(12'h180);
    if (reg_rdata !== 32'h000F_FFFF) $fatal(1, "JET_SEED reads %h after all ones", reg_rdata);
    write_word(12'h184, 32'hFFFF_FFFF, 4'hF);
    read_word(12'h184);
    if (reg_rdata !== 32'h0000_FFFF) $fatal(1, "JET_CONE reads %h after all ones", reg_rdata);
    write_word(12'h180, 32'h00AB_CDEF, 4'h5);
    write_word(12'h184, 32'h1234_5678, 4'h2);
    read_word(12'h180);
    if (reg_rdata !== 32'h000B_FFEF) $fatal(1, "JET_SEED byte strobes: read %h", reg_rdata);
    read_word(12'h184);
    if (reg_rdata !== 32'h0000_56FF) $fatal(1, "JET_CONE byte strobes: read %h", reg_rdata);
    bank_saved = epoch ? bank1 : bank0;
    commit_and_wait(wait_cycles);
    if ((epoch ? jet1 : jet0) !== {16'h56FF, 20'hB_FFEF})
      $fatal(1, "jet word of the new bank: %h", epoch ? jet1 : jet0);
    if ((epoch ? jet0 : jet1) !== jet_word(bank_saved))
      $fatal(1, "jet word of the old bank changed to %h", epoch ? jet0 : jet1);
    write_word(12'h180, 32'd300, 4'hF);
    write_word(12'h184, 32'd900, 4'hF);
    idle(DRAIN);
    commit_and_wait(wait_cycles);
    if ((epoch ? jet1 : jet0) !== {16'd900, 20'd300} || (epoch ? jet0 : jet1) !== {16'h56FF, 20'hB_FFEF})
      $fatal(1, "jet words after the second commit: %h %h", jet0, jet1);

    // Tau registers: field widths, byte strobes and the exported layout, then
    // a commit into the other bank while the active one keeps its tau word
    for (int r = 0; r < N_TAU_REGS; r++) begin
      write_word(A_TAU_SEED + 12'(4 * r), 32'hFFFF_FFFF, 4'hF);
      read_word(A_TAU_SEED + 12'(4 * r));
      if (reg_rdata !== TAU_MASK[r])
        $fatal(1, "tau register %0d reads %h after all ones", r, reg_rdata);
      write_word(A_TAU_SEED + 12'(4 * r), 32'h0000_0000, 4'hF);
    end
    write_word(12'h188, 32'h000A_BCDE, 4'hF);
    write_word(12'h18C, 32'h1357_9BDF, 4'hF);
    write_word(12'h190, 32'h0000_8001, 4'hF);
    write_word(12'h194, 32'h0000_00C8, 4'hF);
    write_word(12'h188, 32'h0012_3456, 4'h2);
    write_word(12'h18C, 32'hAAAA_5555, 4'h9);
    write_word(12'h190, 32'h0000_7F00, 4'h2);
    write_word(12'h194, 32'h0000_1234, 4'h2);
    read_word(12'h188);
    if (reg_rdata !== 32'h000A_34DE) $fatal(1, "TAU_SEED byte strobes: read %h", reg_rdata);
    read_word(12'h18C);
    if (reg_rdata !== 32'hAA57_9B55) $fatal(1, "TAU_CONE byte strobes: read %h", reg_rdata);
    read_word(12'h190);
    if (reg_rdata !== 32'h0000_7F01) $fatal(1, "TAU_STRIP byte strobes: read %h", reg_rdata);
    read_word(12'h194);
    if (reg_rdata !== 32'h0000_00C8) $fatal(1, "TAU_ISO_REL byte strobes: read %h", reg_rdata);
    bank_saved = epoch ? bank1 : bank0;
    tau_saved  = epoch ? tau1 : tau0;
    idle(DRAIN);
    commit_and_wait(wait_cycles);
    if ((epoch ? tau1 : tau0) !== {8'hC8, 8'h7F, 8'h01, 16'hAA57, 16'h9B55, 20'hA_34DE})
      $fatal(1, "tau word of the new bank: %h", epoch ? tau1 : tau0);
    if ((epoch ? tau0 : tau1) !== tau_saved)
      $fatal(1, "tau word of the old bank changed to %h", epoch ? tau0 : tau1);
    if ((epoch ? bank1 : bank0) !== bank_saved)
      $fatal(1, "tau registers changed the datapath bank");
    for (int r = 0; r < N_TAU_REGS; r++) write_word(A_TAU_SEED + 12'(4 * r), TAU_DEFAULT[r], 4'hF);
    idle(DRAIN);
    commit_and_wait(wait_cycles);
    if ((epoch ? tau1 : tau0) !== {8'd64, 8'd22, 8'd5, 16'd8403, 16'd525, 20'd1280} ||
        (epoch ? tau0 : tau1) !== {8'hC8, 8'h7F, 8'h01, 16'hAA57, 16'h9B55, 20'hA_34DE})
      $fatal(1, "tau words after the second commit: %h %h", tau0, tau1);

    // Random traffic with resets and commits
    for (int i = 0; i < 40000; i++) begin
      int kind;
      kind = $urandom % 100;
      random_events();
      if (commit_req && commit_ack) begin
        step();
        commit_req = 1'b0;
      end else if (!commit_req && presetn && ($urandom % 300 == 0)) begin
        commit_req = 1'b1;
      end
      if (kind < 30) begin
        int g;
        g = $urandom % 5;
        reg_rd = 1'b1;
        reg_addr = (g == 0) ? random_config_addr() :
            (g == 1) ? 12'h800 + 12'(4 * ($urandom % 8)) :
            (g == 2) ? 12'h900 + 12'(4 * ($urandom % 64)) :
            (g == 3) ? 12'hA00 + 12'(4 * ($urandom % 64)) : 12'($urandom & 32'hFFC);
      end else if (kind < 40 && !commit_req && presetn) begin
        reg_wr = 1'b1;
        reg_addr = random_config_addr();
        reg_wdata = $urandom;
        reg_strb = 4'($urandom);
      end else if (kind == 40 && ($urandom % 8 == 0)) begin
        cnt_clear = 1'b1;
      end
      if (rst_n && ($urandom % 2500 == 0)) rst_n = 1'b0;
      else if (!rst_n && ($urandom % 3 == 0)) rst_n = 1'b1;

      // The link counters' own reset copy, low alone for a cycle or two
      if (link_reset_alone && ($urandom % 2 == 0)) link_reset_alone = 1'b0;
      else if (rst_n && ($urandom % 2500 == 0)) begin
        link_reset_alone = 1'b1;
        link_resets++;
      end
      if (presetn && ($urandom % 4000 == 0)) begin
        presetn = 1'b0;
        commit_req = 1'b0;
      end else if (!presetn && ($urandom % 3 == 0)) presetn = 1'b1;
      if (!presetn) begin
        reg_wr = 1'b0;
        reg_rd = 1'b0;
      end
      step();
    end

    if (link_resets == 0) $fatal(1, "no reset of the link counters alone");
    $display(
        "TEST PASSED %0d cycles, %0d reads, %0d config writes, %0d commits, %0d link counter resets",
        cycle, reads, writes, copies, link_resets);
    $finish;
  end

endmodule
`default_nettype wire
