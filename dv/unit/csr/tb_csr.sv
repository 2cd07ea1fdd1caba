`default_nettype none
// Unit test of brm_csr with six brm_inst_regs behind it, wired as in the chip top
`include "brm_defs.vh"

module tb_csr;

  localparam int N_INST = `BRM_N_INST;
  localparam int CFG_W = `BRM_CFG_W;
  localparam int N_LINKS = `BRM_N_LINKS;
  localparam int N_DROP_CNT = 3 * `BRM_N_REGIONS;
  localparam int DRAIN = `BRM_COMMIT_DRAIN;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;
  localparam int WATCHDOG = 400000;

  // Register addresses
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_COMMIT = 16'h0004;
  localparam logic [15:0] A_SOFT_RESET = 16'h0008;
  localparam logic [15:0] A_CNT_CLEAR = 16'h000C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] A_IRQ_MASK = 16'h0014;
  localparam logic [15:0] A_TM_ERRORS = 16'h0018;
  localparam logic [15:0] A_SUBSTITUTED = 16'h001C;
  localparam logic [15:0] A_ORDER_ERRORS = 16'h0020;
  localparam logic [15:0] A_DISCARDED = 16'h0024;
  localparam logic [15:0] A_JET_OVERFLOW = 16'h0028;
  localparam logic [15:0] A_LINK_CONE = 16'h0100;
  localparam logic [15:0] A_MUON_CONE = 16'h0104;
  localparam logic [15:0] A_EP_WINDOW = 16'h0108;
  localparam logic [15:0] A_RES_THR = 16'h0140;
  localparam logic [15:0] A_JET_SEED = 16'h0180;
  localparam logic [15:0] A_JET_CONE = 16'h0184;
  localparam logic [11:0] L_EVENTS = 12'h800;
  localparam logic [11:0] L_FLAGGED = 12'h804;
  localparam logic [11:0] L_OVERRUNS = 12'h808;
  localparam logic [11:0] L_STATUS = 12'h80C;
  localparam logic [11:0] A_SPY_CTRL = 12'hC00;
  localparam logic [11:0] A_SPY_DATA = 12'hC18;
  localparam logic [31:0] CHIP_ID = 32'h4252_4D31;
  localparam int IRQ_COMMIT = 11;

  // Wait states of a chip register access and of one answered by an instance
  localparam int WAITS_CHIP = 1;
  localparam int WAITS_INSTANCE = 3;
  localparam int WAITS_SPY_DATA = 5;
  localparam int WAITS_PLAY = 11;

  // Vertex association and pile-up weight registers
  localparam int N_RES = 16;
  localparam int N_DZ = 4;
  localparam int N_BANDS = 3;
  localparam int N_WT = 32;
  localparam int CONE_BITS = 20;
  localparam int EP_BITS = 16;
  localparam int RES_BITS = 14;
  localparam int DZ_BITS = 10;
  localparam int PU_BITS = 20;
  localparam int WT_BITS = 16;
  localparam int SEED_BITS = 20;
  localparam int JET_CONE_BITS = 16;
  localparam int JET_CFG_W = `BRM_JET_CFG_W;
  localparam int SEED_DEFAULT = 1280;
  localparam int JET_CONE_DEFAULT = 8403;
  localparam int DZ_DEFAULT[N_DZ] = '{12, 14, 16, 20};
  localparam int R0_DEFAULT = 4728;
  localparam int RMIN_DEFAULT = 5;
  localparam real WT_MEDIAN = 5.9;
  localparam real WT_RMS[3] = '{4.0, 4.5, 4.1};

  // Tau registers, with their field masks and reset values
  localparam logic [15:0] A_TAU_OVERFLOW = 16'h0040;
  localparam logic [15:0] A_TAU_SEED = 16'h0188;
  localparam logic [15:0] A_TAU_CONE = 16'h018C;
  localparam logic [15:0] A_TAU_STRIP = 16'h0190;
  localparam logic [15:0] A_TAU_ISO_REL = 16'h0194;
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

  // Chip-level signals
  logic                              rst_n;
  logic                              presetn;
  wire                               cfg_rst_n = rst_n | presetn;
  logic [                      15:0] paddr;
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic [                      31:0] pwdata;
  logic [                       3:0] pstrb;
  logic [                       2:0] pprot;
  wire  [                      31:0] prdata;
  wire                               pready;
  wire                               pslverr;
  wire                               irq;
  wire  [                N_INST-1:0] reg_wr;
  wire  [                N_INST-1:0] reg_rd;
  wire  [                      11:0] reg_addr;
  wire  [                      31:0] reg_wdata;
  wire  [                       3:0] reg_strb;
  wire  [             N_INST*32-1:0] reg_rdata;
  wire                               commit_req;
  wire  [                N_INST-1:0] reg_ready;
  wire  [                N_INST-1:0] commit_ack;
  wire  [                N_INST-1:0] soft_reset;
  wire  [                N_INST-1:0] cnt_clear;
  logic [                N_INST-1:0] ev_inst_flagged;
  logic                              ev_tm_error;
  logic                              ev_subst;
  logic                              ev_order_error;
  logic [                       6:0] ev_discard_cnt;
  logic [                N_INST-1:0] ev_jet_overflow;
  logic [                N_INST-1:0] ev_tau_overflow;
  logic [                N_INST-1:0] ev_event;
  logic [                N_INST-1:0] ev_overrun;
  wire  [                N_INST-1:0] epoch;
  wire  [                 CFG_W-1:0] bank0                       [N_INST];
  wire  [                 CFG_W-1:0] bank1                       [N_INST];
  wire  [             JET_CFG_W-1:0] jet0                        [N_INST];
  wire  [             JET_CFG_W-1:0] jet1                        [N_INST];
  wire  [             TAU_CFG_W-1:0] tau0                        [N_INST];
  wire  [             TAU_CFG_W-1:0] tau1                        [N_INST];
  wire  [N_DROP_CNT*`BRM_LATE_W-1:0] no_late_drops = '0;
  logic [                N_INST-1:0] inst_rst_n_reg;
  wire  [             N_INST*32-1:0] bus_rdata;
  wire  [                N_INST-1:0] bus_ready;
  wire  [                N_INST-1:0] bus_error;

  brm_csr u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .presetn        (presetn),
      .s_apb_paddr    (paddr),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (pstrb),
      .s_apb_pprot    (pprot),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .irq            (irq),
      .m_reg_wr       (reg_wr),
      .m_reg_rd       (reg_rd),
      .m_reg_addr     (reg_addr),
      .m_reg_wdata    (reg_wdata),
      .m_reg_strb     (reg_strb),
      .s_reg_rdata    (bus_rdata),
      .s_reg_ready    (bus_ready),
      .s_reg_error    (bus_error),
      .m_commit_req   (commit_req),
      .s_commit_ack   (commit_ack),
      .m_soft_reset   (soft_reset),
      .m_cnt_clear    (cnt_clear),
      .ev_inst_flagged(ev_inst_flagged),
      .ev_tm_error    (ev_tm_error),
      .ev_subst       (ev_subst),
      .ev_order_error (ev_order_error),
      .ev_discard_cnt (ev_discard_cnt),
      .ev_jet_overflow(ev_jet_overflow),
      .ev_tau_overflow(ev_tau_overflow)
  );

  // Instance resets as the chip top builds them
  always @(posedge clk) inst_rst_n_reg <= {N_INST{rst_n}} & ~soft_reset;

  // Slow answers. brm_inst_regs answers in the next cycle, so the testbench holds
  // the answer back by answer_delay cycles, as the spy does for SPY_DATA and
  // PLAY, and can refuse it. A datapath reset drops the held answer.
  int                answer_delay = 0;
  bit                answer_refuse = 1'b0;
  int                held_count = 0;
  logic [N_INST-1:0] held_ready;
  logic [      31:0] held_rdata           [N_INST];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_count <= 0;
    end else if (answer_delay > 0 && reg_ready != '0) begin
      held_count <= answer_delay;
      held_ready <= reg_ready;
      for (int i = 0; i < N_INST; i++) held_rdata[i] <= reg_rdata[32*i+:32];
    end else if (held_count > 0) begin
      held_count <= held_count - 1;
    end
  end

  // A held answer is given even when the delay has been set back to zero,
  // as the spy answers an access that s_apb_presetn cut short.
  for (genvar i = 0; i < N_INST; i++) begin : g_answer
    wire slow_ready = (held_count == 1) && held_ready[i];
    assign bus_ready[i] = ((answer_delay == 0) && reg_ready[i]) || slow_ready;
    assign bus_error[i] = bus_ready[i] && answer_refuse;
    assign bus_rdata[32*i+:32] = slow_ready ? held_rdata[i] : reg_rdata[32*i+:32];
  end

  for (genvar i = 0; i < N_INST; i++) begin : g_inst
    brm_inst_regs u_regs (
        .clk            (clk),
        .rst_n          (inst_rst_n_reg[i]),
        .link_rst_n     (inst_rst_n_reg[i]),
        .presetn        (presetn),
        .cfg_rst_n      (cfg_rst_n),
        .s_reg_wr       (reg_wr[i]),
        .s_reg_rd       (reg_rd[i]),
        .s_reg_addr     (reg_addr),
        .s_reg_wdata    (reg_wdata),
        .s_reg_strb     (reg_strb),
        .m_reg_rdata    (reg_rdata[32*i+:32]),
        .m_reg_ready    (reg_ready[i]),
        .cfg_commit_req (commit_req),
        .m_commit_ack   (commit_ack[i]),
        .cnt_clear      (cnt_clear[i]),
        .cfg_epoch      (epoch[i]),
        .cfg_bank0      (bank0[i]),
        .cfg_bank1      (bank1[i]),
        .cfg_jet0       (jet0[i]),
        .cfg_jet1       (jet1[i]),
        .cfg_tau0       (tau0[i]),
        .cfg_tau1       (tau1[i]),
        .ev_event       (ev_event[i]),
        .ev_flagged     (ev_inst_flagged[i]),
        .ev_overrun     (ev_overrun[i]),
        .ev_link_valid  (1'b0),
        .ev_link_crc    ({N_LINKS{1'b0}}),
        .ev_link_framing({N_LINKS{1'b0}}),
        .ev_link_id     ({N_LINKS{1'b0}}),
        .ev_drops_valid (1'b0),
        .ev_drops       ({N_DROP_CNT * `BRM_DROP_W{1'b0}}),
        .ev_late_drops  (no_late_drops)
    );
  end

  // Model
  logic   [ CFG_W-1:0] shadow_bank;
  logic   [ CFG_W-1:0] default_bank;
  logic                model_commit;
  logic   [N_INST-1:0] model_waiting;
  logic   [N_INST-1:0] model_soft;
  logic   [      11:0] model_status;
  logic   [      11:0] model_mask;
  longint              model_chip_counts[     4];
  longint              model_events     [N_INST];
  longint              model_flagged    [N_INST];
  longint              model_overruns   [N_INST];
  longint              model_jet        [N_INST];
  logic   [N_INST-1:0] model_epoch;
  logic   [ CFG_W-1:0] model_active     [N_INST];
  int                  transfers;
  int                  errors_seen;
  int                  commit_waits;
  int                  held_writes;
  int                  hold_min;
  int                  apb_resets;
  int                  commits;
  longint              cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Register-bus writes
  logic [N_INST-1:0] bus_wr_mask;
  logic [      11:0] bus_wr_addr;
  logic [      31:0] bus_wr_data;
  logic [       3:0] bus_wr_strb;
  logic              bus_wr_commit;
  int                bus_wr_count = 0;

  always @(posedge clk) begin
    if (|reg_wr) begin
      bus_wr_mask   <= reg_wr;
      bus_wr_addr   <= reg_addr;
      bus_wr_data   <= reg_wdata;
      bus_wr_strb   <= reg_strb;
      bus_wr_commit <= commit_req;
      bus_wr_count  <= bus_wr_count + 1;
    end
  end

  // Tau model
  longint        model_tau    [    N_INST];
  logic   [31:0] tau_shadow   [N_TAU_REGS];
  logic   [31:0] tau_committed[N_TAU_REGS];
  logic   [31:0] tau_active   [    N_INST] [N_TAU_REGS];

  // The configuration helpers are kept out of line, because the tasks that call
  // them are inlined at every call site and the bank image is 1992 bits wide.

  // Bank position and width of the configuration register at a byte address, width 0 if none
  function automatic int cfg_field(logic [15:0] a, output int lsb);
    /*verilator no_inline_task*/
    lsb = 0;
    if (a[15:10] != 0 || a[1:0] != 0) return 0;
    if (a == 16'h0100) return CONE_BITS;
    if (a == 16'h0104) begin
      lsb = 20;
      return CONE_BITS;
    end
    if (a == 16'h0108) begin
      lsb = 40;
      return EP_BITS;
    end
    if (a >= 16'h0110 && a <= 16'h011C) begin
      lsb = `BRM_CFG_DZ_LSB + DZ_BITS * ((a - 16'h0110) / 4);
      return DZ_BITS;
    end
    if (a == 16'h0120) begin
      lsb = 320;
      return PU_BITS;
    end
    if (a == 16'h0124) begin
      lsb = 340;
      return PU_BITS;
    end
    if (a >= 16'h0130 && a <= 16'h0138) begin
      lsb = `BRM_CFG_ALPHA0_LSB + PU_BITS * ((a - 16'h0130) / 4);
      return PU_BITS;
    end
    if (a >= 16'h0140 && a <= 16'h017C) begin
      lsb = `BRM_CFG_RES_LSB + RES_BITS * ((a - 16'h0140) / 4);
      return RES_BITS;
    end
    if (a == A_JET_SEED) begin
      lsb = `BRM_CFG_JET_LSB;
      return SEED_BITS;
    end
    if (a == A_JET_CONE) begin
      lsb = `BRM_CFG_JET_LSB + SEED_BITS;
      return JET_CONE_BITS;
    end
    if (a >= 16'h0200 && a <= 16'h037C) begin
      lsb = `BRM_CFG_WT_LSB + WT_BITS * ((a - 16'h0200) / 4);
      return WT_BITS;
    end
    return 0;
  endfunction

  function automatic logic [31:0] field_of(logic [CFG_W-1:0] bank, logic [15:0] a);
    /*verilator no_inline_task*/
    int               lsb;
    int               width;
    logic [CFG_W-1:0] shifted;
    width   = cfg_field(a, lsb);
    shifted = bank >> lsb;
    return shifted[31:0] & 32'((64'd1 << width) - 1);
  endfunction

  function automatic logic [CFG_W-1:0] with_field(logic [CFG_W-1:0] bank, logic [15:0] a,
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

  // Reset values of the configuration registers
  function automatic logic [CFG_W-1:0] make_default_bank();
    /*verilator no_inline_task*/
    logic [CFG_W-1:0] v = '0;
    real              c = $ln((720.0 / 3.14159265358979323846) ** 2 / 16.0);
    int               alpha0 = int'((WT_MEDIAN - c) * 16384.0);
    v = with_field(v, 16'h0100, 529);
    v = with_field(v, 16'h0104, 2116);
    v = with_field(v, 16'h0108, 32'h2008);
    for (int n = 0; n < N_RES; n++) v = with_field(v, 16'h0140 + 16'(4 * n), 8 + 4 * n);
    for (int n = 0; n < N_DZ; n++) v = with_field(v, 16'h0110 + 16'(4 * n), DZ_DEFAULT[n]);
    v = with_field(v, 16'h0120, R0_DEFAULT);
    v = with_field(v, 16'h0124, RMIN_DEFAULT);
    v = with_field(v, A_JET_SEED, SEED_DEFAULT);
    v = with_field(v, A_JET_CONE, JET_CONE_DEFAULT);
    for (int b = 0; b < N_BANDS; b++) begin
      v = with_field(v, 16'h0130 + 16'(4 * b), 32'(alpha0));
      for (int t = 0; t < N_WT; t++)
      v = with_field(
          v,
          16'h0200 + 16'(128 * b + 4 * t),
          32'(int'(32768.0 * erf(
              (t / 2.0) / (WT_RMS[b] * $sqrt(2.0)))))
      );
    end
    return v;
  endfunction

  function automatic logic [CFG_W-1:0] shadow_vec();
    return shadow_bank;
  endfunction

  // Jet configuration word of a bank, {JET_CONE, JET_SEED}
  function automatic logic [JET_CFG_W-1:0] jet_word(logic [CFG_W-1:0] bank);
    /*verilator no_inline_task*/
    logic [31:0] seed = field_of(bank, A_JET_SEED);
    logic [31:0] cone = field_of(bank, A_JET_CONE);
    return {cone[JET_CONE_BITS-1:0], seed[SEED_BITS-1:0]};
  endfunction

  // Tau registers: index of the register at a byte address, -1 if none
  function automatic int tau_index(logic [15:0] a);
    case (a)
      A_TAU_SEED: return 0;
      A_TAU_CONE: return 1;
      A_TAU_STRIP: return 2;
      A_TAU_ISO_REL: return 3;
      default: return -1;
    endcase
  endfunction

  // Exported tau configuration, {TAU_ISO_REL, TAU_STRIP_PHI, TAU_STRIP_ETA,
  // TAU_ISO, TAU_SIGNAL, TAU_SEED}
  function automatic logic [TAU_CFG_W-1:0] tau_word(logic [31:0] regs[N_TAU_REGS]);
    return {
      regs[3][7:0], regs[2][15:8], regs[2][7:0], regs[1][31:16], regs[1][15:0], regs[0][19:0]
    };
  endfunction

  function automatic logic [31:0] config_read(logic [15:0] a);
    return field_of(shadow_bank, a);
  endfunction

  task automatic config_write(logic [15:0] a, logic [31:0] d, logic [3:0] s);
    int lsb;
    int width = cfg_field(a, lsb);
    if (width != 0)
      shadow_bank = with_field(
          shadow_bank, a, merge(field_of(shadow_bank, a), d, s, 32'((64'd1 << width) - 1))
      );
  endtask

  // Any word of the configuration space 0x100 to 0x3FC, mapped or not
  function automatic logic [15:0] random_config_addr();
    case ($urandom % 4)
      0: return 16'h0100 + 16'(4 * ($urandom % 16));
      1: return 16'h0100 + 16'(4 * ($urandom % 64));
      default: return 16'h0200 + 16'(4 * ($urandom % 128));
    endcase
  endfunction

  task automatic model_apb_reset();
    shadow_bank  = default_bank;
    tau_shadow   = TAU_DEFAULT;
    model_commit = 1'b0;
    model_soft   = '0;
    model_status = '0;
    model_mask   = '0;
  endtask

  task automatic model_datapath_reset();
    model_soft = '0;
    foreach (model_chip_counts[i]) model_chip_counts[i] = 0;
    foreach (model_jet[i]) model_jet[i] = 0;
    foreach (model_tau[i]) model_tau[i] = 0;
    for (int i = 0; i < N_INST; i++) begin
      model_events[i]   = 0;
      model_flagged[i]  = 0;
      model_overruns[i] = 0;
    end
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strb,
                                        logic [31:0] field);
    logic [31:0] r = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) r[8*b+:8] = data[8*b+:8];
    return r & field;
  endfunction

  function automatic longint sat_add(longint value, longint add);
    return (value + add > COUNT_MAX) ? COUNT_MAX : value + add;
  endfunction

  // Expected response of one transfer, from the register map. A held
  // configuration write has waits -1, because its wait states follow COMMIT.
  task automatic expect_response(input logic [15:0] a, input logic write, output logic err,
                                 output logic [31:0] data, output int waits);
    int   page = a[15:12];
    int   group = a[11:8];
    int   word = a[7:2];
    logic aligned = (a[1:0] == 2'd0);
    int   lsb;
    err   = 1'b0;
    data  = 32'd0;
    waits = WAITS_CHIP;
    if (page == 0 && group == 0 && aligned && word <= 15 + N_INST) begin
      if (!rst_n && (word == 2 || word == 3 || word >= 6)) err = 1'b1;
      else
        case (word)
          0: data = CHIP_ID;
          1: data = {31'd0, model_commit};
          2: data = {26'd0, model_soft};
          4: data = {20'd0, model_status};
          5: data = {20'd0, model_mask};
          6, 7, 8, 9: data = 32'(model_chip_counts[word-6]);
          10, 11, 12, 13, 14, 15: data = 32'(model_jet[word-10]);
          16, 17, 18, 19, 20, 21: data = 32'(model_tau[word-16]);
          default: data = 32'd0;
        endcase
    end else if (cfg_field(a, lsb) != 0) begin
      data  = config_read(a);
      waits = write ? -1 : WAITS_INSTANCE;
    end else if (tau_index(a) >= 0) begin
      data  = tau_shadow[tau_index(a)];
      waits = write ? -1 : WAITS_INSTANCE;
    end else if (page >= 1 && page <= N_INST && aligned &&
                 ((group == 8 && word < 4) || (group == 9 && word < 63) ||
                  (group == 10 && word < N_DROP_CNT) || (group == 12 && word < 7))) begin
      // No spy sits behind this testbench, so its group reads zero from brm_inst_regs
      int i = page - 1;
      if (!rst_n || model_soft[i]) begin
        err = 1'b1;
      end else begin
        waits = WAITS_INSTANCE;
        if (group == 8)
          data = (word == 0) ? 32'(model_events[i]) : (word == 1) ? 32'(model_flagged[i]) :
              (word == 2) ? 32'(model_overruns[i]) :
              {30'd0, model_commit && model_waiting[i], model_epoch[i]};
      end
    end else begin
      err = 1'b1;
    end
    if (err || write) data = 32'd0;
  endtask

  // Write side effects, applied once the transfer completed without error
  task automatic model_write(logic [15:0] a, logic [31:0] d, logic [3:0] s);
    int word = a[7:2];
    if (a[15:8] == 8'h00) begin
      case (word)
        1:
        if (s[0] && d[0]) begin
          model_commit  = 1'b1;
          tau_committed = tau_shadow;
        end
        2:
        if (s[0]) begin
          model_soft = d[5:0];
          for (int i = 0; i < N_INST; i++) if (model_soft[i]) model_datapath_reset_inst(i);
        end
        3: begin
          for (int i = 0; i < N_INST; i++)
          if (s[0] && d[i]) begin
            model_events[i]   = 0;
            model_flagged[i]  = 0;
            model_overruns[i] = 0;
          end
          if (s[1] && d[8]) begin
            foreach (model_chip_counts[i]) model_chip_counts[i] = 0;
            foreach (model_jet[i]) model_jet[i] = 0;
            foreach (model_tau[i]) model_tau[i] = 0;
          end
        end
        4: model_status = model_status & ~merge(32'd0, d, s, 32'hF3F);
        5: model_mask = merge({20'd0, model_mask}, d, s, 32'hF3F);
        default: ;
      endcase
    end else if (tau_index(a) >= 0) begin
      tau_shadow[tau_index(a)] = merge(tau_shadow[tau_index(a)], d, s, TAU_MASK[tau_index(a)]);
    end else begin
      config_write(a, d, s);
    end
  endtask

  // APB master, driven at the falling edge
  task automatic apb(input logic [15:0] a, input logic write, input logic [31:0] d,
                     input logic [3:0] s, output logic [31:0] rdata, output logic err,
                     output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = a;
    pwrite  = write;
    pwdata  = write ? d : $urandom;
    pstrb   = write ? s : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits = 0;
    commit_waits = 0;
    while (!pready) begin
      if (commit_req) commit_waits++;
      if (pslverr !== 1'b0 || prdata !== 32'd0)
        $fatal(1, "PSLVERR %b PRDATA %h with PREADY low, transfer to 0x%04h", pslverr, prdata, a);
      @(negedge clk);
      waits++;
      if (waits > 2000) $fatal(1, "transfer to 0x%04h never completed", a);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
    if (err) errors_seen++;
  endtask

  // Checked transfer: compare with the model, then apply the write
  task automatic access (input logic [15:0] a, input logic write, input logic [31:0] d,
                         input logic [3:0] s, output int waits);
    logic        err_expect;
    logic [31:0] data_expect;
    logic [31:0] rdata;
    logic        err;
    int          waits_expect;
    expect_response(a, write, err_expect, data_expect, waits_expect);
    apb(a, write, d, s, rdata, err, waits);
    if (waits_expect < 0) begin
      waits_expect = WAITS_CHIP + commit_waits;
      if (commit_waits > 0) begin
        held_writes++;
        if (commit_waits < hold_min) hold_min = commit_waits;
      end
    end
    if (waits != waits_expect)
      $fatal(
          1,
          "%s 0x%04h (rst_n %0d soft %b, %0d cycles with COMMIT pending): %0d wait states, expected %0d",
          write ? "write" : "read",
          a,
          rst_n,
          model_soft,
          commit_waits,
          waits,
          waits_expect
      );
    if (err !== err_expect || rdata !== (write ? 32'd0 : data_expect))
      $fatal(
          1,
          "%s 0x%04h data 0x%08h strb %h (rst_n %0d soft %b): expected err %0d data 0x%08h, observed err %0d data 0x%08h",
          write ? "write" : "read",
          a,
          d,
          s,
          rst_n,
          model_soft,
          err_expect,
          data_expect,
          err,
          rdata
      );
    if (write && !err) model_write(a, d, s);
    if (irq !== |(model_status & model_mask))
      $fatal(1, "irq %0d with status %h mask %h", irq, model_status, model_mask);
  endtask

  // Transfer whose register-bus answer the testbench delays by delay cycles and
  // refuses if asked. A positive cut asserts rst_n that many cycles after
  // the first access cycle, so 1 meets the cycle in which the strobe is
  // issued. Only an access that waits for an instance fails then.
  task automatic slow_access(input logic [15:0] a, input logic write, input int delay,
                             input bit refuse, input int cut, output int waits);
    logic        err_expect;
    logic [31:0] data_expect;
    logic [31:0] rdata;
    logic        err;
    logic [31:0] d;
    bit          to_instance;
    int          waits_expect;
    d = $urandom;
    to_instance = (a[15:12] != 4'h0);
    expect_response(a, write, err_expect, data_expect, waits_expect);
    waits_expect += delay;
    if (refuse || (cut > 0 && to_instance)) begin
      err_expect  = 1'b1;
      data_expect = 32'd0;
    end

    // rst_n first low in cycle A + cut ends the transfer in the next cycle
    if (cut > 0 && to_instance && cut + 1 < waits_expect) waits_expect = cut + 1;
    answer_delay  = delay;
    answer_refuse = refuse;

    psel    = 1'b1;
    penable = 1'b0;
    paddr   = a;
    pwrite  = write;
    pwdata  = d;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      if (pslverr !== 1'b0 || prdata !== 32'd0)
        $fatal(1, "PSLVERR %b PRDATA %h with PREADY low, transfer to 0x%04h", pslverr, prdata, a);
      @(negedge clk);
      waits++;
      if (waits == cut) rst_n = 1'b0;
      if (waits > 2000) $fatal(1, "transfer to 0x%04h never completed", a);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
    if (err) errors_seen++;
    answer_delay  = 0;
    answer_refuse = 1'b0;

    if (waits != waits_expect)
      $fatal(
          1,
          "%s 0x%04h, answer %0d cycles late, rst_n from access cycle %0d: %0d wait states, expected %0d",
          write ? "write" : "read",
          a,
          delay,
          cut,
          waits,
          waits_expect
      );
    if (err !== err_expect || (!write && rdata !== data_expect))
      $fatal(
          1,
          "%s 0x%04h, answer %0d cycles late, refused %0d, rst_n from access cycle %0d: expected err %0d data 0x%08h, observed err %0d data 0x%08h",
          write ? "write" : "read",
          a,
          delay,
          refuse,
          cut,
          err_expect,
          data_expect,
          err,
          rdata
      );
    if (write && !err) model_write(a, d, 4'hF);
    if (cut > 0) model_datapath_reset();
    if (irq !== |(model_status & model_mask))
      $fatal(1, "irq %0d with status %h mask %h", irq, model_status, model_mask);
  endtask

  // s_apb_presetn low for len cycles from access cycle fall of a spy access
  // whose answer comes delay cycles late, then a checked transfer to next with
  // its setup phase in the first cycle after the rise. A transfer cut short
  // this way would have had PREADY in cycle P = A + 3 + delay, and the next
  // one waits for that cycle before its own wait states begin. A cut of zero
  // or more asserts rst_n for one cycle in that access cycle of the next
  // transfer, which ends the wait in the cycle after. The fall must be 2 or
  // later, because brm_inst_regs drops an answer that presetn meets.
  task automatic apb_reset_in_spy_access(input logic [15:0] a, input logic write, input int delay,
                                         input int fall, input int len, input logic [15:0] next,
                                         input logic next_write, input int cut, output int extra);
    logic        err_expect;
    logic [31:0] data_expect;
    logic [31:0] d;
    logic [31:0] rdata;
    logic        err;
    int          waits;
    int          waits_expect;
    int          ready_cycle;
    int          next_start;
    int          released;

    // Spy access cut short in its access cycle fall, answered at P - 1
    answer_delay = delay;
    psel         = 1'b1;
    penable      = 1'b0;
    paddr        = a;
    pwrite       = write;
    pwdata       = $urandom;
    pstrb        = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    repeat (fall) @(negedge clk);
    apb_reset(len);
    answer_delay = 0;
    ready_cycle  = WAITS_INSTANCE + delay;
    next_start   = fall + len + 1;

    // Next transfer, counted in cycles from the access phase of the first
    released    = ready_cycle;
    if (cut >= 0 && next_start + cut + 1 < released) released = next_start + cut + 1;
    extra   = (released > next_start) ? released - next_start : 0;
    d       = $urandom;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = next;
    pwrite  = next_write;
    pwdata  = d;
    pstrb   = next_write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    if (extra == 0) expect_response(next, next_write, err_expect, data_expect, waits_expect);
    while (!pready) begin
      if (pslverr !== 1'b0 || prdata !== 32'd0)
        $fatal(
            1, "PSLVERR %b PRDATA %h with PREADY low, transfer to 0x%04h", pslverr, prdata, next
        );
      if (waits == cut) rst_n = 1'b0;
      @(negedge clk);
      if (waits == cut) begin
        rst_n = 1'b1;
        model_datapath_reset();
      end
      waits++;
      if (waits > 2000) $fatal(1, "transfer to 0x%04h never completed", next);
      if (waits == extra) expect_response(next, next_write, err_expect, data_expect, waits_expect);
    end
    if (waits < extra) expect_response(next, next_write, err_expect, data_expect, waits_expect);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
    if (err) errors_seen++;

    if (waits != waits_expect + extra)
      $fatal(
          1,
          "%s 0x%04h after s_apb_presetn cut short a spy access from cycle %0d for %0d cycles, answer %0d cycles late: %0d wait states, expected %0d + %0d",
          next_write ? "write" : "read",
          next,
          fall,
          len,
          delay,
          waits,
          extra,
          waits_expect
      );
    if (err !== err_expect || (!next_write && rdata !== data_expect))
      $fatal(
          1,
          "%s 0x%04h after s_apb_presetn cut short a spy access: expected err %0d data 0x%08h, observed err %0d data 0x%08h",
          next_write ? "write" : "read",
          next,
          err_expect,
          data_expect,
          err,
          rdata
      );
    if (next_write && !err) model_write(next, d, 4'hF);
  endtask

  task automatic rd(logic [15:0] a);
    int waits;
    access (a, 1'b0, 32'd0, 4'h0, waits);
  endtask

  task automatic wr(logic [15:0] a, logic [31:0] d, logic [3:0] s = 4'hF);
    int waits;
    access (a, 1'b1, d, s, waits);
  endtask

  function automatic logic [15:0] inst_addr(int i, logic [11:0] offset);
    return 16'(16'h1000 * (i + 1)) + {4'h0, offset};
  endfunction

  // One-cycle event pulses on the chip and instance inputs
  task automatic pulse(logic [N_INST-1:0] events, logic [N_INST-1:0] flagged,
                       logic [N_INST-1:0] overrun, logic tm, logic subst, logic order,
                       logic [6:0] discard, logic [N_INST-1:0] jet = '0,
                       logic [N_INST-1:0] tau = '0);
    ev_event = events;
    ev_inst_flagged = flagged;
    ev_overrun = overrun;
    ev_tm_error = tm;
    ev_subst = subst;
    ev_order_error = order;
    ev_discard_cnt = discard;
    ev_jet_overflow = jet;
    ev_tau_overflow = tau;
    @(negedge clk);
    {ev_event, ev_inst_flagged, ev_overrun, ev_tm_error, ev_subst, ev_order_error} = '0;
    ev_discard_cnt = '0;
    ev_jet_overflow = '0;
    ev_tau_overflow = '0;
    if (presetn) begin
      model_status[N_INST-1:0] |= flagged;
      if (tm) model_status[8] = 1'b1;
      if (order) model_status[9] = 1'b1;
      if (subst) model_status[10] = 1'b1;
    end
    if (rst_n) begin
      model_chip_counts[0] = sat_add(model_chip_counts[0], tm);
      model_chip_counts[1] = sat_add(model_chip_counts[1], subst);
      model_chip_counts[2] = sat_add(model_chip_counts[2], order);
      model_chip_counts[3] = sat_add(model_chip_counts[3], discard);
      for (int s = 0; s < N_INST; s++) model_jet[s] = sat_add(model_jet[s], jet[s]);
      for (int s = 0; s < N_INST; s++) model_tau[s] = sat_add(model_tau[s], tau[s]);
      for (int i = 0; i < N_INST; i++)
      if (!model_soft[i]) begin
        model_events[i]   = sat_add(model_events[i], events[i]);
        model_flagged[i]  = sat_add(model_flagged[i], flagged[i]);
        model_overruns[i] = sat_add(model_overruns[i], overrun[i]);
      end
    end
  endtask

  task automatic random_pulses(int n);
    repeat (n)
      pulse(6'($urandom), 6'($urandom % 3 == 0 ? $urandom : 0), 6'($urandom), $urandom % 5 == 0,
            $urandom % 7 == 0, $urandom % 9 == 0, 7'($urandom % 4 == 0 ? $urandom : 0),
            6'($urandom % 3 == 0 ? $urandom : 0), 6'($urandom % 3 == 0 ? $urandom : 0));
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  // Poll COMMIT until it clears, then update the active configuration model
  task automatic finish_commit(logic [CFG_W-1:0] committed);
    logic [31:0] rdata;
    logic        err;
    int          waits;
    int          polls = 0;
    do begin
      apb(A_COMMIT, 1'b0, 32'd0, 4'h0, rdata, err, waits);
      if (err) $fatal(1, "COMMIT read refused");
      polls++;
      if (polls > 1000) $fatal(1, "COMMIT never cleared");
    end while (rdata[0]);
    model_commit = 1'b0;
    model_status[IRQ_COMMIT] = 1'b1;
    commits++;
    for (int i = 0; i < N_INST; i++) begin
      model_epoch[i]  = !model_epoch[i];
      model_active[i] = committed;
      tau_active[i]   = tau_committed;
    end
    check_active();
  endtask

  // Instance access while COMMIT is pending. It must take the wait states of
  // any instance access, with COMMIT high in each of them, and a write must
  // reach that instance alone and leave every active bank as it was.
  task automatic pending_access(int i, logic [11:0] offset, logic write, logic [31:0] d = 32'd0);
    int waits;
    int count_before = bus_wr_count;
    if (commit_req !== 1'b1)
      $fatal(1, "COMMIT cleared before the access to instance %0d offset 0x%03h", i, offset);
    access (inst_addr(i, offset), write, d, write ? 4'hF : 4'h0, waits);
    if (waits != WAITS_INSTANCE || commit_waits != waits)
      $fatal(
          1,
          "%s instance %0d offset 0x%03h with COMMIT pending: %0d wait states, %0d with COMMIT high",
          write ? "write" : "read",
          i,
          offset,
          waits,
          commit_waits
      );
    if (write && (bus_wr_count != count_before + 1 || bus_wr_mask !== N_INST'(1 << i) ||
                  bus_wr_addr !== offset || bus_wr_data !== d || bus_wr_strb !== 4'hF ||
                  bus_wr_commit !== 1'b1))
      $fatal(
          1,
          "write instance %0d offset 0x%03h data 0x%08h: %0d strobes, last to %b at 0x%03h data 0x%08h strb %h COMMIT %b",
          i,
          offset,
          d,
          bus_wr_count - count_before,
          bus_wr_mask,
          bus_wr_addr,
          bus_wr_data,
          bus_wr_strb,
          bus_wr_commit
      );
    if (!write && bus_wr_count != count_before)
      $fatal(1, "read instance %0d offset 0x%03h issued a register-bus write", i, offset);
    check_active();
  endtask

  task automatic commit_all();
    logic [CFG_W-1:0] committed = shadow_vec();
    wr(A_COMMIT, 32'd1);
    model_commit = 1'b1;
    finish_commit(committed);
  endtask

  task automatic check_active();
    logic [JET_CFG_W-1:0] jet_expect;
    for (int i = 0; i < N_INST; i++) begin
      if (epoch[i] !== model_epoch[i] || (epoch[i] ? bank1[i] : bank0[i]) !== model_active[i])
        $fatal(
            1,
            "instance %0d active config: expected epoch %0d %h, observed %0d %h",
            i,
            model_epoch[i],
            model_active[i],
            epoch[i],
            epoch[i] ? bank1[i] : bank0[i]
        );
      jet_expect = jet_word(model_active[i]);
      if ((epoch[i] ? jet1[i] : jet0[i]) !== jet_expect)
        $fatal(
            1,
            "instance %0d jet config: expected %h, observed %h",
            i,
            jet_expect,
            epoch[i] ? jet1[i] : jet0[i]
        );
      if ((epoch[i] ? tau1[i] : tau0[i]) !== tau_word(tau_active[i]))
        $fatal(
            1,
            "instance %0d tau config: expected %h, observed %h",
            i,
            tau_word(
                tau_active[i]
            ),
            epoch[i] ? tau1[i] : tau0[i]
        );
    end
  endtask

  task automatic read_everything();
    for (int w = 0; w <= 15 + N_INST; w++) rd(16'(4 * w));
    for (int w = 0; w < 192; w++) rd(16'h0100 + 16'(4 * w));
    for (int i = 0; i < N_INST; i++)
      for (int w = 0; w < 4; w++) rd(inst_addr(i, 12'h800 + 12'(4 * w)));
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  longint             t_start;
  int                 waits_fast;
  int                 extra;
  longint             t_copy        [2];
  int                 waits;
  logic   [     31:0] rdata;
  logic               err;
  logic   [CFG_W-1:0] committed;
  logic               ready_at_fall;

  initial begin
    void'($urandom(32'd2718));
    transfers = 0;
    errors_seen = 0;
    held_writes = 0;
    hold_min = 1 << 30;
    apb_resets = 0;
    commits = 0;
    cycle = 0;
    {psel, penable, pwrite} = '0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    {ev_event, ev_inst_flagged, ev_overrun, ev_tm_error, ev_subst, ev_order_error} = '0;
    ev_discard_cnt = '0;
    ev_jet_overflow = '0;
    ev_tau_overflow = '0;
    default_bank = make_default_bank();
    model_apb_reset();
    model_datapath_reset();
    model_waiting = '0;
    model_epoch   = '0;
    for (int i = 0; i < N_INST; i++) model_active[i] = shadow_vec();
    for (int i = 0; i < N_INST; i++) tau_active[i] = TAU_DEFAULT;

    // Both resets, then a transfer whose setup is the first cycle after
    rst_n   = 1'b0;
    presetn = 1'b0;
    idle(4);
    rst_n   = 1'b1;
    presetn = 1'b1;
    rd(A_ID);
    check_active();
    read_everything();

    // Chip registers with byte strobes
    wr(A_IRQ_MASK, 32'hFFFF_FFFF, 4'h1);
    rd(A_IRQ_MASK);
    wr(A_IRQ_MASK, 32'h0000_0A00, 4'h2);
    rd(A_IRQ_MASK);
    wr(A_IRQ_MASK, 32'h0000_0000, 4'hC);
    rd(A_IRQ_MASK);
    wr(A_SOFT_RESET, 32'h0000_0015, 4'hE);
    rd(A_SOFT_RESET);
    wr(A_COMMIT, 32'h0000_0001, 4'hE);
    rd(A_COMMIT);
    wr(A_ID, 32'h0, 4'hF);
    rd(A_ID);
    for (int i = 0; i < 200; i++) begin
      int w;
      w = ($urandom % 2) ? ($urandom % 3) : 16 + $urandom % 16;
      wr(16'h0100 + 16'(4 * w), $urandom, 4'($urandom));
      if (i % 5 == 0) rd(16'h0100 + 16'(4 * w));
    end

    // Vertex cuts and pile-up registers, mapped and unmapped words of their range
    for (int w = 0; w < 192; w++) wr(16'h0100 + 16'(4 * w), $urandom, 4'hF);
    read_everything();
    for (int i = 0; i < 400; i++) begin
      logic [15:0] a;
      a = random_config_addr();
      wr(a, $urandom, 4'($urandom));
      if (i % 4 == 0) rd(a);
    end

    // Unmapped addresses: PSLVERR, zero data, no effect
    foreach (unmapped[n]) begin
      rd(unmapped[n]);
      wr(unmapped[n], 32'hFFFF_FFFF);
    end
    read_everything();

    // Interrupts and counters
    wr(A_IRQ_MASK, 32'hFFF);
    random_pulses(40);
    read_everything();
    wr(A_IRQ_STATUS, 32'h0000_0F3F, 4'h1);
    rd(A_IRQ_STATUS);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'h2);
    rd(A_IRQ_STATUS);

    // Jet registers: read back through the field masks and byte strobes
    rd(A_JET_SEED);
    rd(A_JET_CONE);
    wr(A_JET_SEED, 32'hFFFF_FFFF);
    rd(A_JET_SEED);
    wr(A_JET_CONE, 32'hFFFF_FFFF);
    rd(A_JET_CONE);
    wr(A_JET_SEED, 32'h0003_0201, 4'h5);
    rd(A_JET_SEED);
    wr(A_JET_CONE, 32'h0000_2000, 4'h2);
    rd(A_JET_CONE);

    // Jet overflow counters count without an interrupt and ignore writes
    wr(A_IRQ_STATUS, 32'h0000_0FFF);
    for (int s = 0; s < N_INST; s++) begin
      repeat (s + 1) pulse('0, '0, '0, 1'b0, 1'b0, 1'b0, 7'd0, 6'(1 << s));
    end
    pulse('0, '0, '0, 1'b0, 1'b0, 1'b0, 7'd0, 6'h3F);
    for (int s = 0; s < N_INST; s++) begin
      rd(A_JET_OVERFLOW + 16'(4 * s));
      wr(A_JET_OVERFLOW + 16'(4 * s), 32'h0);
    end
    rd(A_IRQ_STATUS);
    if (irq !== 1'b0) $fatal(1, "jet overflow raised irq");
    jet_read_timing(0);
    jet_read_timing(5);
    jet_clear_timing();

    // Tau registers: field masks and byte strobes, then both active banks
    for (int r = 0; r < N_TAU_REGS; r++) begin
      logic [15:0] a;
      a = A_TAU_SEED + 16'(4 * r);
      rd(a);
      wr(a, 32'hFFFF_FFFF);
      rd(a);
      wr(a, 32'h0000_0000);
      rd(a);
      wr(a, 32'hA5C3_5A3C, 4'h5);
      rd(a);
      wr(a, 32'h1234_5678, 4'hA);
      rd(a);
    end
    commit_all();
    wr(A_TAU_SEED, 32'h000A_BCDE);
    wr(A_TAU_CONE, 32'h1357_9BDF);
    wr(A_TAU_STRIP, 32'h0000_8001);
    wr(A_TAU_ISO_REL, 32'h0000_00C8);
    commit_all();
    for (int r = 0; r < N_TAU_REGS; r++)
    wr(A_TAU_SEED + 16'(4 * r), TAU_DEFAULT[r] ^ 32'h0000_0101);
    commit_all();
    committed = shadow_vec();
    wr(A_COMMIT, 32'd1);
    model_commit = 1'b1;
    t_start = cycle;
    wr(A_TAU_CONE, 32'h0BAD_F00D);
    if (cycle - t_start < DRAIN / 2)
      $fatal(1, "tau write not held by COMMIT (%0d cycles)", cycle - t_start);
    model_commit = 1'b0;
    model_status[IRQ_COMMIT] = 1'b1;
    commits++;
    for (int i = 0; i < N_INST; i++) begin
      model_epoch[i]  = !model_epoch[i];
      model_active[i] = committed;
      tau_active[i]   = tau_committed;
    end
    check_active();
    rd(A_TAU_CONE);
    commit_all();

    // Tau overflow counters count without an interrupt and ignore writes
    wr(A_IRQ_STATUS, 32'h0000_0FFF);
    for (int s = 0; s < N_INST; s++) begin
      repeat (2 * s + 1) pulse('0, '0, '0, 1'b0, 1'b0, 1'b0, 7'd0, 6'h00, 6'(1 << s));
    end
    pulse('0, '0, '0, 1'b0, 1'b0, 1'b0, 7'd0, 6'h15, 6'h3F);
    for (int s = 0; s < N_INST; s++) begin
      rd(A_TAU_OVERFLOW + 16'(4 * s));
      wr(A_TAU_OVERFLOW + 16'(4 * s), 32'hFFFF_FFFF);
      rd(A_JET_OVERFLOW + 16'(4 * s));
    end
    rd(A_IRQ_STATUS);
    if (irq !== 1'b0) $fatal(1, "tau overflow raised irq");
    tau_read_timing(1);
    tau_read_timing(4);
    tau_clear_timing();

    // Instance counter clears leave the tau counters, rst_n clears them
    pulse('0, '0, '0, 1'b0, 1'b0, 1'b0, 7'd0, 6'h00, 6'h2A);
    wr(A_CNT_CLEAR, 32'h0000_003F, 4'h1);
    for (int s = 0; s < N_INST; s++) rd(A_TAU_OVERFLOW + 16'(4 * s));
    rst_n = 1'b0;
    idle(2);
    model_datapath_reset();
    rd(A_TAU_OVERFLOW + 16'd4);
    rst_n = 1'b1;
    for (int s = 0; s < N_INST; s++) rd(A_TAU_OVERFLOW + 16'(4 * s));
    idle(1);

    // Soft reset of one instance, which refuses while the others answer
    wr(A_SOFT_RESET, 32'h0000_0004);
    random_pulses(10);
    for (int i = 0; i < N_INST; i++) begin
      rd(inst_addr(i, L_EVENTS));
      wr(inst_addr(i, L_EVENTS), 32'h1);
    end
    wr(A_SOFT_RESET, 32'h0000_0000);
    rd(inst_addr(2, L_EVENTS));
    rd(inst_addr(2, L_STATUS));

    // Commit with every instance acknowledging
    commit_all();
    rd(A_IRQ_STATUS);
    for (int i = 0; i < N_INST; i++) rd(inst_addr(i, L_STATUS));
    wr(A_IRQ_STATUS, 32'h800);

    // Drain: the next commit copies BRM_COMMIT_DRAIN cycles after this one
    wr(A_LINK_CONE, 32'h1_2345);
    committed = shadow_vec();
    t_start   = cycle;
    wr(A_COMMIT, 32'd1);
    model_commit = 1'b1;
    @(posedge epoch[0] or negedge epoch[0]);
    t_copy[0] = cycle;
    @(negedge clk);
    finish_commit(committed);
    wr(A_MUON_CONE, 32'h5_4321);
    committed = shadow_vec();
    wr(A_COMMIT, 32'd1);
    model_commit = 1'b1;
    @(posedge epoch[0] or negedge epoch[0]);
    t_copy[1] = cycle;
    @(negedge clk);
    if (t_copy[1] - t_copy[0] != DRAIN)
      $fatal(
          1,
          "drain: second copy %0d cycles after the first, expected %0d",
          t_copy[1] - t_copy[0],
          DRAIN
      );
    finish_commit(committed);

    // A configuration write waits while COMMIT is pending
    wr(A_EP_WINDOW, 32'h0000_3010);
    committed = shadow_vec();
    wr(A_COMMIT, 32'd1);
    model_commit  = 1'b1;
    model_waiting = '1;
    rd(inst_addr(4, L_STATUS));
    t_start = cycle;
    wr(A_RES_THR + 16'd8, 32'h0000_0155);
    if (cycle - t_start < DRAIN / 2)
      $fatal(1, "config write not held by COMMIT (%0d cycles)", cycle - t_start);
    model_commit = 1'b0;
    model_waiting = '0;
    model_status[IRQ_COMMIT] = 1'b1;
    rd(A_COMMIT);
    rd(A_IRQ_STATUS);
    commits++;
    for (int i = 0; i < N_INST; i++) begin
      model_epoch[i]  = !model_epoch[i];
      model_active[i] = committed;
      tau_active[i]   = tau_committed;
    end
    check_active();
    rd(A_RES_THR + 16'd8);

    // Instance accesses while a second COMMIT waits for the drain of the first.
    // Only the broadcast configuration write is held. Offsets 0x900, 0x904,
    // 0x988 and 0xA40 differ from LINK_CONE, MUON_CONE, TAU_SEED and a
    // PU_WEIGHT word in bit 11 alone, so a write that leaked into the shadow
    // would show in the commit below.
    idle(DRAIN);
    wr(A_LINK_CONE, 32'h0_0ABC);
    committed = shadow_vec();
    wr(A_COMMIT, 32'd1);
    finish_commit(committed);
    committed = shadow_vec();
    wr(A_COMMIT, 32'd1);
    model_commit  = 1'b1;
    model_waiting = '1;
    pending_access(3, 12'hC14, 1'b1, 32'h0000_0A05);
    pending_access(3, 12'hC14, 1'b0);
    pending_access(0, L_STATUS, 1'b0);
    pending_access(0, 12'h904, 1'b1, 32'h0001_2345);
    rd(A_MUON_CONE);
    pending_access(1, L_EVENTS, 1'b1, 32'hFFFF_FFFF);
    pending_access(1, L_EVENTS, 1'b0);
    pending_access(2, 12'h900, 1'b1, 32'h000F_FFFF);
    pending_access(2, L_FLAGGED, 1'b0);
    pending_access(4, 12'h988, 1'b1, 32'h000A_BCDE);
    pending_access(4, L_OVERRUNS, 1'b0);
    pending_access(5, 12'hA40, 1'b1, 32'h0000_7FFF);
    pending_access(5, 12'hC08, 1'b1, 32'h0000_00C6);
    pending_access(5, L_STATUS, 1'b0);
    pending_access(1, 12'hC14, 1'b1, 32'h0000_3F2F);
    rd(A_LINK_CONE);
    rd(A_TAU_SEED);
    rd(16'h0240);
    rd(A_COMMIT);

    // The configuration write that follows is held until COMMIT clears
    wr(A_RES_THR + 16'd12, 32'h0000_0222);
    if (commit_waits == 0 || bus_wr_mask !== '1 || bus_wr_commit !== 1'b0)
      $fatal(
          1,
          "config write with COMMIT pending: held %0d cycles, strobe to %b with COMMIT %b",
          commit_waits,
          bus_wr_mask,
          bus_wr_commit
      );
    model_commit = 1'b0;
    model_waiting = '0;
    model_status[IRQ_COMMIT] = 1'b1;
    commits++;
    for (int i = 0; i < N_INST; i++) begin
      model_epoch[i]  = !model_epoch[i];
      model_active[i] = committed;
      tau_active[i]   = tau_committed;
    end
    check_active();
    rd(A_RES_THR + 16'd12);
    rd(A_IRQ_STATUS);
    for (int i = 0; i < N_INST; i++) rd(inst_addr(i, L_STATUS));
    commit_all();

    // Commit with instance 3 in soft reset: it acknowledges at once
    wr(A_SOFT_RESET, 32'h0000_0008);
    wr(A_LINK_CONE, 32'h0_0777);
    committed = shadow_vec();
    wr(A_COMMIT, 32'd1);
    model_commit = 1'b1;
    idle(3);
    if (commit_ack !== 6'b001000) $fatal(1, "acks with instance 3 in reset: %b", commit_ack);
    finish_commit(committed);
    wr(A_SOFT_RESET, 32'h0000_0000);
    rd(inst_addr(3, L_STATUS));

    // presetn during a pending commit abandons it
    idle(DRAIN);
    commit_all();
    wr(A_LINK_CONE, 32'h0_0999);
    wr(A_COMMIT, 32'd1);
    model_commit = 1'b1;
    idle(20);
    if (commit_ack !== 6'b000000) $fatal(1, "commit acknowledged during the drain");
    presetn = 1'b0;
    idle(2);
    presetn = 1'b1;
    model_apb_reset();
    rd(A_COMMIT);
    idle(DRAIN);
    check_active();
    read_everything();
    presetn = 1'b0;
    idle(1);
    presetn = 1'b1;
    wr(A_IRQ_MASK, 32'h0000_0F00);
    rd(A_IRQ_MASK);

    // s_apb_presetn during transfers, each followed by one in the first cycle after
    random_pulses(6);
    apb_reset_in_transfer(A_CNT_CLEAR, 1'b1, 32'h0000_013F, 0, 1, ready_at_fall);
    rd(A_TM_ERRORS);
    rd(inst_addr(2, L_EVENTS));
    random_pulses(6);
    apb_reset_in_transfer(A_CNT_CLEAR, 1'b1, 32'h0000_013F, 1, 2, ready_at_fall);
    if (ready_at_fall !== 1'b1)
      $fatal(1, "CNT_CLEAR not completing in the first cycle of s_apb_presetn");
    wr(A_LINK_CONE, 32'h0_0444);
    rd(A_TM_ERRORS);
    rd(inst_addr(2, L_EVENTS));
    wr(A_IRQ_MASK, 32'h0000_0FFF);
    random_pulses(6);
    apb_reset_in_transfer(inst_addr(2, L_FLAGGED), 1'b0, 32'd0, 1, 1, ready_at_fall);
    rd(inst_addr(2, L_FLAGGED));
    rd(A_IRQ_MASK);
    apb_reset_in_transfer(inst_addr(4, L_EVENTS), 1'b0, 32'd0, 2, 3, ready_at_fall);
    wr(A_SOFT_RESET, 32'h0000_0010);
    rd(inst_addr(4, L_EVENTS));
    apb_reset_in_transfer(16'h7800, 1'b1, 32'hFFFF_FFFF, 0, 1, ready_at_fall);
    rd(A_SOFT_RESET);
    rd(inst_addr(4, L_EVENTS));
    apb_reset_in_transfer(A_MUON_CONE, 1'b0, 32'd0, 2, 2, ready_at_fall);
    rd(A_MUON_CONE);

    // Configuration writes held for a few cycles at the end of a drain
    for (int j = 0; j < 6; j++) begin
      commit_all();
      committed = shadow_vec();
      wr(A_COMMIT, 32'd1);
      model_commit = 1'b1;
      idle(DRAIN - 14 + j);
      wr(A_RES_THR + 16'(4 * j), 32'h0000_0100 + 32'(j));
      finish_commit(committed);
    end

    // A held configuration write ends with the abandoned COMMIT
    idle(DRAIN);
    commit_all();
    wr(A_LINK_CONE, 32'h0_0555);
    wr(A_COMMIT, 32'd1);
    model_commit = 1'b1;
    apb_reset_in_transfer(A_MUON_CONE, 1'b1, 32'h0_0666, 6, 2, ready_at_fall);
    wr(A_EP_WINDOW, 32'h0000_2211);
    rd(A_COMMIT);
    rd(A_MUON_CONE);
    idle(DRAIN);
    check_active();

    // Datapath registers refuse during a datapath reset, configuration works
    random_pulses(20);
    rst_n = 1'b0;
    idle(2);
    model_datapath_reset();
    rd(A_TM_ERRORS);
    rd(A_JET_OVERFLOW + 16'd12);
    rd(A_SOFT_RESET);
    wr(A_SOFT_RESET, 32'h1);
    rd(A_CNT_CLEAR);
    rd(inst_addr(0, L_EVENTS));
    rd(inst_addr(5, L_STATUS));
    wr(A_MUON_CONE, 32'h0_1111);
    rd(A_MUON_CONE);
    rd(A_IRQ_MASK);
    commit_all();
    rst_n = 1'b1;
    rd(A_TM_ERRORS);
    read_everything();
    rst_n = 1'b0;
    idle(1);
    rst_n = 1'b1;
    model_datapath_reset();
    rd(inst_addr(1, L_EVENTS));

    // Soft reset release, first access right after
    wr(A_SOFT_RESET, 32'h0000_0020);
    wr(A_SOFT_RESET, 32'h0000_0000);
    model_datapath_reset_inst(5);
    rd(inst_addr(5, L_FLAGGED));

    // Slow and refused register-bus answers. The wait states grow by the
    // delay, two for a SPY_DATA answer and eight for a PLAY write.
    random_pulses(10);
    slow_access(inst_addr(2, L_EVENTS), 1'b0, 0, 1'b0, -1, waits_fast);
    slow_access(inst_addr(2, L_STATUS), 1'b0, 2, 1'b0, -1, waits);
    if (waits != waits_fast + 2)
      $fatal(
          1, "read answered 2 cycles late took %0d wait states, %0d when on time", waits, waits_fast
      );
    slow_access(inst_addr(4, L_FLAGGED), 1'b0, 8, 1'b0, -1, waits);
    if (waits != waits_fast + 8)
      $fatal(
          1, "read answered 8 cycles late took %0d wait states, %0d when on time", waits, waits_fast
      );
    slow_access(inst_addr(1, L_EVENTS), 1'b1, 8, 1'b0, -1, waits);
    if (waits != waits_fast + 8)
      $fatal(
          1,
          "write answered 8 cycles late took %0d wait states, %0d when on time",
          waits,
          waits_fast
      );
    slow_access(A_LINK_CONE, 1'b0, 5, 1'b0, -1, waits);
    if (waits != waits_fast + 5)
      $fatal(1, "configuration read answered 5 cycles late took %0d wait states", waits);
    slow_access(inst_addr(1, A_SPY_DATA), 1'b0, 2, 1'b0, -1, waits);
    if (waits != WAITS_SPY_DATA) $fatal(1, "SPY_DATA read took %0d wait states", waits);
    slow_access(inst_addr(1, A_SPY_DATA), 1'b1, 2, 1'b0, -1, waits);
    if (waits != WAITS_SPY_DATA) $fatal(1, "SPY_DATA write took %0d wait states", waits);
    slow_access(inst_addr(5, A_SPY_CTRL), 1'b1, 8, 1'b0, -1, waits);
    if (waits != WAITS_PLAY) $fatal(1, "PLAY write took %0d wait states", waits);
    rd(inst_addr(5, A_SPY_CTRL));
    slow_access(inst_addr(0, L_OVERRUNS), 1'b0, 3, 1'b1, -1, waits);
    slow_access(inst_addr(5, L_EVENTS), 1'b1, 2, 1'b1, -1, waits);
    slow_access(inst_addr(3, L_EVENTS), 1'b0, 0, 1'b1, -1, waits);
    rd(inst_addr(3, L_EVENTS));

    // An rst_n in the cycle that issues the strobe fails the instance access,
    // while a configuration read is still answered
    slow_access(inst_addr(3, L_EVENTS), 1'b0, 0, 1'b0, 1, waits);
    rst_n = 1'b1;
    rd(inst_addr(3, L_EVENTS));
    random_pulses(3);
    slow_access(inst_addr(0, L_FLAGGED), 1'b1, 0, 1'b0, 1, waits);
    rst_n = 1'b1;
    wr(inst_addr(0, L_FLAGGED), 32'h5);
    slow_access(A_MUON_CONE, 1'b0, 0, 1'b0, 1, waits);
    rst_n = 1'b1;
    rd(A_MUON_CONE);

    // rst_n while a late answer is awaited
    random_pulses(3);
    slow_access(inst_addr(5, L_EVENTS), 1'b0, 8, 1'b0, 4, waits);
    if (waits > waits_fast + 4)
      $fatal(1, "read cut by rst_n in its wait states ended after %0d wait states", waits);
    idle(1);
    rst_n = 1'b1;
    rd(inst_addr(5, L_EVENTS));
    idle(1);
    random_pulses(3);
    rd(inst_addr(5, L_EVENTS));

    // s_apb_presetn while a spy access waits for its answer. The next transfer
    // waits for the old answer and must not take it for its own.
    random_pulses(4);
    apb_reset_in_spy_access(inst_addr(1, A_SPY_CTRL), 1'b1, 8, 2, 1, inst_addr(1, L_EVENTS), 1'b0,
                            -1, extra);
    if (extra != 7)
      $fatal(1, "PLAY write cut short in access cycle 2: %0d extra wait states", extra);
    apb_reset_in_spy_access(inst_addr(1, A_SPY_CTRL), 1'b1, 8, 3, 1, inst_addr(1, A_SPY_DATA), 1'b1,
                            -1, extra);
    if (extra != 6)
      $fatal(1, "PLAY write cut short in access cycle 3: %0d extra wait states", extra);
    apb_reset_in_spy_access(inst_addr(4, A_SPY_DATA), 1'b0, 2, 2, 1, A_ID, 1'b0, -1, extra);
    apb_reset_in_spy_access(inst_addr(2, A_SPY_CTRL), 1'b1, 8, 4, 3, A_LINK_CONE, 1'b0, -1, extra);
    apb_reset_in_spy_access(inst_addr(0, A_SPY_CTRL), 1'b1, 8, 2, 2, inst_addr(0, L_FLAGGED), 1'b0,
                            -1, extra);
    apb_reset_in_spy_access(inst_addr(5, A_SPY_CTRL), 1'b1, 8, 2, 10, inst_addr(5, L_EVENTS), 1'b0,
                            -1, extra);
    if (extra != 0) $fatal(1, "answer given during s_apb_presetn still held the next transfer");
    random_pulses(2);
    apb_reset_in_spy_access(inst_addr(3, A_SPY_CTRL), 1'b1, 8, 2, 1, A_ID, 1'b0, 1, extra);
    if (extra != 2) $fatal(1, "rst_n did not end the wait for a spy answer: %0d", extra);
    rd(inst_addr(3, L_EVENTS));
    rd(inst_addr(1, L_EVENTS));

    // Counter saturation and clear
`ifndef BRM_GATE
    u_csr.u_discarded.count_reg = 32'hFFFF_FF00;
    model_chip_counts[3] = 64'hFFFF_FF00;
    u_csr.u_tm_errors.count_reg = 32'hFFFF_FFFE;
    model_chip_counts[0] = 64'hFFFF_FFFE;
    u_csr.g_jet_overflow[4].u_count.count_reg = 32'hFFFF_FFFD;
    model_jet[4] = 64'hFFFF_FFFD;
`else
    // Synthesis renames the counter flops, so a netlist run counts from
    // where the test left the chip counters and skips the saturation check.
    $display("SKIP counter saturation of the chip counters: no count_reg in the netlist");
`endif
    g_inst[1].u_regs.u_flagged.count_reg = 32'hFFFF_FFFF;
    model_flagged[1] = COUNT_MAX;
    repeat (4) pulse(6'h3F, 6'h02, 6'h00, 1'b1, 1'b0, 1'b0, 7'd127, 6'h10);
    rd(A_DISCARDED);
    rd(A_TM_ERRORS);
    rd(A_JET_OVERFLOW + 16'd16);
    rd(inst_addr(1, L_FLAGGED));
`ifndef BRM_GATE
    if (model_chip_counts[3] != COUNT_MAX || model_chip_counts[0] != COUNT_MAX ||
        model_jet[4] != COUNT_MAX)
      $fatal(1, "counter model did not saturate");
`endif
    wr(A_CNT_CLEAR, 32'h0000_0100, 4'h1);
    rd(A_DISCARDED);
    rd(A_JET_OVERFLOW + 16'd16);
    wr(A_CNT_CLEAR, 32'h0000_0102, 4'h3);
    rd(A_DISCARDED);
    rd(A_JET_OVERFLOW + 16'd16);
    rd(A_TM_ERRORS);
    rd(inst_addr(1, L_FLAGGED));
    rd(inst_addr(0, L_EVENTS));
    rd(A_CNT_CLEAR);

    // Tau overflow saturation and clear
`ifndef BRM_GATE
    u_csr.g_tau_overflow[2].u_count.count_reg = 32'hFFFF_FFFE;
    model_tau[2] = 64'hFFFF_FFFE;
    repeat (3) pulse('0, '0, '0, 1'b0, 1'b0, 1'b0, 7'd0, 6'h00, 6'h04);
    rd(A_TAU_OVERFLOW + 16'd8);
    if (model_tau[2] != COUNT_MAX) $fatal(1, "tau counter model did not saturate");
    wr(A_CNT_CLEAR, 32'h0000_0100, 4'h1);
    rd(A_TAU_OVERFLOW + 16'd8);
    wr(A_CNT_CLEAR, 32'h0000_0100, 4'h2);
    rd(A_TAU_OVERFLOW + 16'd8);
`endif

    // Random mix
    $display("random from cycle %0d", cycle);
    for (int n = 0; n < 3000; n++) begin
      int kind;
      kind = $urandom % 100;
      if (kind < 10) random_pulses(1 + $urandom % 4);
      else if (kind < 40) rd(random_addr());
      else if (kind < 55) wr(random_config_addr(), $urandom, 4'($urandom));
      else if (kind < 60) wr(A_IRQ_STATUS, $urandom, 4'($urandom));
      else if (kind < 63) wr(A_IRQ_MASK, $urandom, 4'($urandom));
      else if (kind < 66) begin
        wr(A_SOFT_RESET, $urandom % 4 == 0 ? $urandom : 0, 4'($urandom));
      end else if (kind < 68) begin
        logic [31:0] d;
        d = $urandom;
        wr(A_CNT_CLEAR, d, 4'($urandom));
      end else if (kind < 70) begin
        commit_all();
      end else if (kind < 71) begin
        rst_n = 1'b0;
        idle(1 + $urandom % 3);
        model_datapath_reset();
        if ($urandom % 2) rd(random_addr());
        rst_n = 1'b1;
        if ($urandom % 2) rd(random_addr());
        // Instance resets are registered in the top, so events wait a cycle
        idle(1);
      end else if (kind < 72) begin
        apb_reset(1 + $urandom % 3);
      end else begin
        logic [CFG_W-1:0] shadow_before;
        logic             was_pending;
        shadow_before = shadow_vec();
        was_pending   = model_commit;
        wr(random_addr(), $urandom, 4'($urandom));
        if (model_commit && !was_pending) finish_commit(shadow_before);
      end
    end
    wr(A_SOFT_RESET, 32'h0);
    read_everything();
    check_active();

    if (held_writes == 0 || hold_min > 3)
      $fatal(
          1,
          "%0d configuration writes held by COMMIT, the shortest for %0d cycles",
          held_writes,
          hold_min
      );
    $display(
        "TEST PASSED %0d transfers (%0d with PSLVERR, %0d held by COMMIT, the shortest for %0d cycles), %0d commits, %0d s_apb_presetn, %0d cycles",
        transfers, errors_seen, held_writes, hold_min, commits, apb_resets, cycle);
    $finish;
  end

  // s_apb_presetn low for len cycles from this one. The master is reset with
  // the slave, so a transfer it was making still shows in the first low cycle
  // and is gone from the next. PREADY, PSLVERR and PRDATA must be low from the
  // second low cycle through the first cycle after the rise, in which the
  // next transfer may begin its setup phase.
  task automatic apb_reset(int len);
    presetn = 1'b0;
    for (int k = 1; k <= len; k++) begin
      @(negedge clk);
      if (k == 1) begin
        psel    = 1'b0;
        penable = 1'b0;
      end
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== 32'd0)
        $fatal(
            1,
            "cycle %0d of %0d after s_apb_presetn fell: PREADY %b PSLVERR %b PRDATA %h",
            k,
            len,
            pready,
            pslverr,
            prdata
        );
      if (k == len) presetn = 1'b1;
    end
    model_apb_reset();
    apb_resets++;
  endtask

  // s_apb_presetn first low in access cycle fall of a transfer (0 is its first
  // access cycle). A write of the rst_n domain that began before that cycle
  // stands, and one that began in it has no effect. Returns PREADY of the
  // first low cycle, which is what it would have been without the reset.
  task automatic apb_reset_in_transfer(input logic [15:0] a, input logic write,
                                       input logic [31:0] d, input int fall, input int len,
                                       output logic ready_at_fall);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = a;
    pwrite  = write;
    pwdata  = d;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    repeat (fall) @(negedge clk);
    ready_at_fall = pready;
    if (fall > 0 && write && ready_at_fall && !pslverr) model_write(a, d, 4'hF);
    apb_reset(len);
  endtask

  // A chip counter read returns the count held in its first access cycle, so
  // a pulse in the setup cycle is seen and one in the access cycle is not
  task automatic jet_read_timing(int lane);
    logic   [15:0] a = A_JET_OVERFLOW + 16'(4 * lane);
    longint        old_count = model_jet[lane];
    longint        seen = sat_add(old_count, 1);
    int            waits = 0;
    psel                  = 1'b1;
    penable               = 1'b0;
    paddr                 = a;
    pwrite                = 1'b0;
    pstrb                 = 4'h0;
    ev_jet_overflow[lane] = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    ev_jet_overflow[lane] = 1'b0;
    while (!pready) begin
      @(negedge clk);
      if (++waits > 2000) $fatal(1, "JET_OVERFLOW read never completed");
    end
    if (pslverr || prdata !== 32'(seen))
      $fatal(
          1,
          "JET_OVERFLOW %0d: expected %0d with a pulse in the setup cycle, read %0d err %0d",
          lane,
          seen,
          prdata,
          pslverr
      );
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
    model_jet[lane] = sat_add(old_count, 2);
    rd(a);
  endtask

  // CNT_CLEAR with its access phase in cycle A: a count landing in A + 2 is
  // cleared, one landing in A + 3 is kept
  task automatic jet_clear_timing();
    pulse('0, '0, '0, 1'b0, 1'b0, 1'b0, 7'd0, 6'h3F);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = A_CNT_CLEAR;
    pwrite  = 1'b1;
    pwdata  = 32'h0000_0100;
    pstrb   = 4'h2;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    if (!pready || pslverr) $fatal(1, "CNT_CLEAR did not complete in one wait state");
    ev_jet_overflow = 6'b000001;
    @(negedge clk);
    psel            = 1'b0;
    penable         = 1'b0;
    ev_jet_overflow = 6'b000010;
    @(negedge clk);
    ev_jet_overflow = '0;
    transfers++;
    foreach (model_chip_counts[i]) model_chip_counts[i] = 0;
    foreach (model_jet[i]) model_jet[i] = 0;
    foreach (model_tau[i]) model_tau[i] = 0;
    model_jet[1] = 1;
    for (int s = 0; s < N_INST; s++) rd(A_JET_OVERFLOW + 16'(4 * s));
  endtask

  // Tau overflow counters, with the read and clear timing of the jet ones
  task automatic tau_read_timing(int lane);
    logic   [15:0] a = A_TAU_OVERFLOW + 16'(4 * lane);
    longint        old_count = model_tau[lane];
    longint        seen = sat_add(old_count, 1);
    int            waits = 0;
    psel                  = 1'b1;
    penable               = 1'b0;
    paddr                 = a;
    pwrite                = 1'b0;
    pstrb                 = 4'h0;
    ev_tau_overflow[lane] = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    ev_tau_overflow[lane] = 1'b0;
    while (!pready) begin
      @(negedge clk);
      if (++waits > 2000) $fatal(1, "TAU_OVERFLOW read never completed");
    end
    if (pslverr || prdata !== 32'(seen))
      $fatal(
          1,
          "TAU_OVERFLOW %0d: expected %0d with a pulse in the setup cycle, read %0d err %0d",
          lane,
          seen,
          prdata,
          pslverr
      );
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
    model_tau[lane] = sat_add(old_count, 2);
    rd(a);
  endtask

  task automatic tau_clear_timing();
    pulse('0, '0, '0, 1'b0, 1'b0, 1'b0, 7'd0, 6'h00, 6'h3F);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = A_CNT_CLEAR;
    pwrite  = 1'b1;
    pwdata  = 32'h0000_0100;
    pstrb   = 4'h2;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    if (!pready || pslverr) $fatal(1, "CNT_CLEAR did not complete in one wait state");
    ev_tau_overflow = 6'b000100;
    @(negedge clk);
    psel            = 1'b0;
    penable         = 1'b0;
    ev_tau_overflow = 6'b100000;
    @(negedge clk);
    ev_tau_overflow = '0;
    transfers++;
    foreach (model_chip_counts[i]) model_chip_counts[i] = 0;
    foreach (model_jet[i]) model_jet[i] = 0;
    foreach (model_tau[i]) model_tau[i] = 0;
    model_tau[5] = 1;
    for (int s = 0; s < N_INST; s++) begin
      rd(A_TAU_OVERFLOW + 16'(4 * s));
      rd(A_JET_OVERFLOW + 16'(4 * s));
    end
  endtask

  task automatic model_datapath_reset_inst(int i);
    model_events[i]   = 0;
    model_flagged[i]  = 0;
    model_overruns[i] = 0;
  endtask

  function automatic logic [15:0] random_addr();
    case ($urandom % 6)
      0: return 16'(4 * ($urandom % 18));
      1: return random_config_addr();
      2: return inst_addr($urandom % 6, 12'h800 + 12'(4 * ($urandom % 6)));
      3: return inst_addr($urandom % 6, 12'h900 + 12'(4 * ($urandom % 64)));
      4: return inst_addr($urandom % 6, 12'hA00 + 12'(4 * ($urandom % 64)));
      default: return 16'($urandom);
    endcase
  endfunction

  logic [15:0] unmapped[] = '{
      16'h0058,
      16'h00FC,
      16'h0002,
      16'h0101,
      16'h010C,
      16'h013C,
      16'h0198,
      16'h01FC,
      16'h0119,
      16'h0128,
      16'h012C,
      16'h0380,
      16'h03FC,
      16'h0400,
      16'h0800,
      16'h0FFC,
      16'h1000,
      16'h1100,
      16'h1810,
      16'h19FC,
      16'h1AD8,
      16'h1B00,
      16'h6FFC,
      16'h7800,
      16'hF000
  };

endmodule
`default_nettype wire
