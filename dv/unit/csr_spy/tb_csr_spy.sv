`default_nettype none
// Unit test of brm_csr with the spy and registers of instance 0 behind it
`include "brm_defs.vh"

module tb_csr_spy;

  localparam int N_INST = `BRM_N_INST;
  localparam int N_OBJ = `BRM_N_OBJ_LINKS;
  localparam int DATA_W = `BRM_DATA_W;
  localparam int CFG_W = `BRM_CFG_W;
  localparam int JET_CFG_W = `BRM_JET_CFG_W;
  localparam int N_DROP_CNT = 3 * `BRM_N_REGIONS;
  localparam int WATCHDOG = 20000;

  // Registers of instance 0
  localparam logic [15:0] A_EVENTS = 16'h1800;
  localparam logic [15:0] A_SPY_CTRL = 16'h1C00;
  localparam logic [15:0] A_SPY_STATUS = 16'h1C04;
  localparam logic [15:0] A_SPY_DATA = 16'h1C18;
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [31:0] CHIP_ID = 32'h4252_4D31;
  localparam logic [31:0] CMD_PLAY_ONE = 32'h0001_0002;
  localparam logic [31:0] CMD_STOP = 32'h0000_0008;
  localparam logic [31:0] STATE_PLAY_ARMED = 32'd5;

  // Wait states of the register map
  localparam int WAITS_CHIP = 1;
  localparam int WAITS_INSTANCE = 3;
  localparam int WAITS_SPY_DATA = 5;
  localparam int WAITS_PLAY = 11;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                              rst_n;
  logic                              presetn;
  wire                               cfg_rst_n = rst_n | presetn;
  logic [                      15:0] paddr;
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic [                      31:0] pwdata;
  logic [                       3:0] pstrb;
  wire  [                      31:0] prdata;
  wire                               pready;
  wire                               pslverr;
  wire                               irq;
  wire  [                N_INST-1:0] reg_wr;
  wire  [                N_INST-1:0] reg_rd;
  wire  [                      11:0] reg_addr;
  wire  [                      31:0] reg_wdata;
  wire  [                       3:0] reg_strb;
  wire                               commit_req;
  wire                               commit_ack;
  wire  [                N_INST-1:0] soft_reset;
  wire  [                N_INST-1:0] cnt_clear;
  logic                              ev_event;
  wire                               inst_rst_n = rst_n && !soft_reset[0];
  wire                               spy_rst_n;
  wire                               regs_rst_n;
  wire                               spy_hit = (reg_addr[11:8] == 4'hC);
  wire  [                      31:0] spy_rdata;
  wire                               spy_ready;
  wire                               spy_error;
  wire  [                      31:0] regs_rdata;
  wire                               regs_ready;
  wire  [                      31:0] inst_rdata = spy_ready ? spy_rdata : regs_rdata;
  wire                               inst_ready = spy_ready || regs_ready;
  wire  [          N_OBJ*DATA_W-1:0] obj_tdata;
  wire  [                 N_OBJ-1:0] obj_tvalid;
  wire  [                 N_OBJ-1:0] obj_tlast;
  wire  [                DATA_W-1:0] vtx_tdata;
  wire                               vtx_tvalid;
  wire                               vtx_tlast;
  wire  [                      31:0] rx_id_out;
  wire                               out_playback;
  wire                               epoch;
  wire  [                 CFG_W-1:0] bank0;
  wire  [                 CFG_W-1:0] bank1;
  wire  [             JET_CFG_W-1:0] jet0;
  wire  [             JET_CFG_W-1:0] jet1;
  wire  [N_DROP_CNT*`BRM_LATE_W-1:0] no_late_drops = '0;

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
      .s_apb_pprot    (3'd0),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .irq            (irq),
      .m_reg_wr       (reg_wr),
      .m_reg_rd       (reg_rd),
      .m_reg_addr     (reg_addr),
      .m_reg_wdata    (reg_wdata),
      .m_reg_strb     (reg_strb),
      .s_reg_rdata    ({{(N_INST - 1) * 32{1'b0}}, inst_rdata}),
      .s_reg_ready    ({{(N_INST - 1) {1'b0}}, inst_ready}),
      .s_reg_error    ({{(N_INST - 1) {1'b0}}, spy_error}),
      .m_commit_req   (commit_req),
      .s_commit_ack   ({{(N_INST - 1) {1'b1}}, commit_ack}),
      .m_soft_reset   (soft_reset),
      .m_cnt_clear    (cnt_clear),
      .ev_inst_flagged({N_INST{1'b0}}),
      .ev_tm_error    (1'b0),
      .ev_subst       (1'b0),
      .ev_order_error (1'b0),
      .ev_discard_cnt (7'd0),
      .ev_jet_overflow({N_INST{1'b0}})
  );

  // Instance 0 as the chip builds it: registered reset copies, the spy
  // answering its own group and brm_inst_regs the rest
  brm_reset_copy u_spy_reset (
      .clk    (clk),
      .s_rst_n(inst_rst_n),
      .m_rst_n(spy_rst_n)
  );

  brm_reset_copy u_regs_reset (
      .clk    (clk),
      .s_rst_n(inst_rst_n),
      .m_rst_n(regs_rst_n)
  );

  brm_spy u_spy (
      .clk              (clk),
      .rst_n            (spy_rst_n),
      .s_evt_valid      (1'b0),
      .s_evt_id         (32'd0),
      .s_evt_offset     ('0),
      .s_evt_advance    ('0),
      .s_axis_obj_tdata ('0),
      .s_axis_obj_tvalid('0),
      .s_axis_obj_tlast ('0),
      .s_axis_vtx_tdata ('0),
      .s_axis_vtx_tvalid(1'b0),
      .s_axis_vtx_tlast (1'b0),
      .m_axis_obj_tdata (obj_tdata),
      .m_axis_obj_tvalid(obj_tvalid),
      .m_axis_obj_tlast (obj_tlast),
      .m_axis_vtx_tdata (vtx_tdata),
      .m_axis_vtx_tvalid(vtx_tvalid),
      .m_axis_vtx_tlast (vtx_tlast),
      .rx_id            (32'd0),
      .m_rx_id          (rx_id_out),
      .out_start        (1'b0),
      .m_out_playback   (out_playback),
      .s_reg_wr         (reg_wr[0] && spy_hit),
      .s_reg_rd         (reg_rd[0] && spy_hit),
      .s_reg_addr       (reg_addr),
      .s_reg_wdata      (reg_wdata),
      .s_reg_strb       (reg_strb),
      .m_reg_rdata      (spy_rdata),
      .m_reg_ready      (spy_ready),
      .m_reg_error      (spy_error),
      .cnt_clear        (cnt_clear[0])
  );

  brm_inst_regs u_regs (
      .clk            (clk),
      .rst_n          (regs_rst_n),
      .link_rst_n     (regs_rst_n),
      .presetn        (presetn),
      .cfg_rst_n      (cfg_rst_n),
      .s_reg_wr       (reg_wr[0] && !spy_hit),
      .s_reg_rd       (reg_rd[0] && !spy_hit),
      .s_reg_addr     (reg_addr),
      .s_reg_wdata    (reg_wdata),
      .s_reg_strb     (reg_strb),
      .m_reg_rdata    (regs_rdata),
      .m_reg_ready    (regs_ready),
      .cfg_commit_req (commit_req),
      .m_commit_ack   (commit_ack),
      .cnt_clear      (cnt_clear[0]),
      .cfg_epoch      (epoch),
      .cfg_bank0      (bank0),
      .cfg_bank1      (bank1),
      .cfg_jet0       (jet0),
      .cfg_jet1       (jet1),
      .ev_event       (ev_event),
      .ev_flagged     (1'b0),
      .ev_overrun     (1'b0),
      .ev_link_valid  (1'b0),
      .ev_link_crc    ('0),
      .ev_link_framing('0),
      .ev_link_id     ('0),
      .ev_drops_valid (1'b0),
      .ev_drops       ('0),
      .ev_late_drops  (no_late_drops)
  );

  int events_counted;
  int transfers;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  // APB master, driven at the falling edge. A cut of zero or more asserts
  // rst_n for one cycle in that access cycle.
  task automatic apb(input logic [15:0] a, input logic write, input logic [31:0] d, input int cut,
                     output logic [31:0] rdata, output logic err, output int waits);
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
      if (waits == cut) rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      waits++;
      if (waits > 200) $fatal(1, "transfer to 0x%04h never completed", a);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    transfers++;
  endtask

  task automatic check(input logic [15:0] a, input logic write, input logic [31:0] d, input int cut,
                       input int waits_expect, input logic err_expect,
                       input logic [31:0] data_expect, input string what);
    logic [31:0] rdata;
    logic        err;
    int          waits;
    apb(a, write, d, cut, rdata, err, waits);
    if (waits != waits_expect || err !== err_expect || rdata !== (write ? 32'd0 : data_expect))
      $fatal(
          1,
          "%s: %0d wait states, PSLVERR %0d, data 0x%08h, expected %0d, %0d, 0x%08h",
          what,
          waits,
          err,
          rdata,
          waits_expect,
          err_expect,
          data_expect
      );
  endtask

  // A transfer whose access phase begins in cycle A0 and would have PREADY in
  // A0 + waits, cut short by s_apb_presetn low for len cycles from access
  // cycle fall. The master drops it with the reset and starts the next
  // transfer in the first cycle after the rise, so that one's access phase
  // begins in A0 + fall + len + 1. Returns the wait states that the next
  // transfer has on top of those of the table.
  task automatic cut_by_apb_reset(input logic [15:0] a, input logic write, input logic [31:0] d,
                                  input int waits, input int fall, input int len, output int extra);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = a;
    pwrite  = write;
    pwdata  = d;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    repeat (fall) @(negedge clk);
    presetn = 1'b0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (len - 1) @(negedge clk);
    presetn = 1'b1;
    extra   = waits - (fall + len + 1);
    if (extra < 0) extra = 0;
  endtask

  task automatic count_events(int n);
    repeat (n) begin
      ev_event = 1'b1;
      @(negedge clk);
      ev_event = 1'b0;
      @(negedge clk);
    end
    // The count lands a cycle after the registered event strobe
    repeat (2) @(negedge clk);
    events_counted += n;
  endtask

  task automatic stop_playback();
    check(A_SPY_CTRL, 1'b1, CMD_STOP, -1, WAITS_INSTANCE, 1'b0, 32'd0, "STOP");
    check(A_SPY_STATUS, 1'b0, 32'd0, -1, WAITS_INSTANCE, 1'b0, 32'd0, "SPY_STATUS after STOP");
  endtask

  initial begin
    int extra;
    transfers      = 0;
    events_counted = 0;
    rst_n          = 1'b0;
    presetn        = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    ev_event       = 1'b0;
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    presetn = 1'b1;
    @(negedge clk);
    check(A_SPY_STATUS, 1'b0, 32'd0, -1, WAITS_INSTANCE, 1'b0, 32'd0, "SPY_STATUS after reset");
    check(A_SPY_CTRL, 1'b1, CMD_PLAY_ONE, -1, WAITS_PLAY, 1'b0, 32'd0, "PLAY write");
    check(A_SPY_STATUS, 1'b0, 32'd0, -1, WAITS_INSTANCE, 1'b0, STATE_PLAY_ARMED,
          "SPY_STATUS armed");

    // A read of the write-only SPY_CTRL returns zero and leaves playback armed
    check(A_SPY_CTRL, 1'b0, 32'hFFFF_FFFF, -1, WAITS_INSTANCE, 1'b0, 32'd0, "SPY_CTRL read");
    check(A_SPY_STATUS, 1'b0, 32'd0, -1, WAITS_INSTANCE, 1'b0, STATE_PLAY_ARMED,
          "SPY_STATUS armed after a SPY_CTRL read");
    stop_playback();
    count_events(3);
    check(A_EVENTS, 1'b0, 32'd0, -1, WAITS_INSTANCE, 1'b0, 32'(events_counted), "EVENTS");

    // PLAY write cut short in each of its access cycles, then SPY_STATUS. The
    // write takes effect from access cycle 1 on, when the strobe is out.
    for (int fall = 0; fall <= WAITS_PLAY; fall++) begin
      cut_by_apb_reset(A_SPY_CTRL, 1'b1, CMD_PLAY_ONE, WAITS_PLAY, fall, 1, extra);
      if (fall == 1 && extra != 8) $fatal(1, "longest hold after a PLAY write is %0d", extra);
      check(A_SPY_STATUS, 1'b0, 32'd0, -1, WAITS_INSTANCE + ((fall > 0) ? extra : 0), 1'b0,
            (fall > 0) ? STATE_PLAY_ARMED : 32'd0, $sformatf(
            "SPY_STATUS after PLAY cut in access cycle %0d", fall));
      if (fall > 0) stop_playback();
    end

    // The same with the reset held low for two and for twelve cycles
    cut_by_apb_reset(A_SPY_CTRL, 1'b1, CMD_PLAY_ONE, WAITS_PLAY, 2, 2, extra);
    check(A_SPY_STATUS, 1'b0, 32'd0, -1, WAITS_INSTANCE + extra, 1'b0, STATE_PLAY_ARMED,
          "SPY_STATUS after PLAY cut by a reset of two cycles");
    stop_playback();
    cut_by_apb_reset(A_SPY_CTRL, 1'b1, CMD_PLAY_ONE, WAITS_PLAY, 1, 12, extra);
    if (extra != 0) $fatal(1, "answer during the reset still holds %0d cycles", extra);
    check(A_SPY_STATUS, 1'b0, 32'd0, -1, WAITS_INSTANCE, 1'b0, STATE_PLAY_ARMED,
          "SPY_STATUS after PLAY answered during the reset");
    stop_playback();

    // SPY_DATA write after a cut PLAY: refused, because playback is armed
    cut_by_apb_reset(A_SPY_CTRL, 1'b1, CMD_PLAY_ONE, WAITS_PLAY, 1, 2, extra);
    check(A_SPY_DATA, 1'b1, 32'hDEAD_BEEF, -1, WAITS_INSTANCE + extra, 1'b1, 32'd0,
          "SPY_DATA write after a cut PLAY");
    stop_playback();

    // Another register of the instance after a cut PLAY
    cut_by_apb_reset(A_SPY_CTRL, 1'b1, CMD_PLAY_ONE, WAITS_PLAY, 2, 1, extra);
    check(A_EVENTS, 1'b0, 32'd0, -1, WAITS_INSTANCE + extra, 1'b0, 32'(events_counted),
          "EVENTS after a cut PLAY");
    cut_by_apb_reset(A_SPY_CTRL, 1'b1, CMD_STOP, WAITS_INSTANCE, 1, 1, extra);
    if (extra != 0) $fatal(1, "STOP cut short held the next transfer for %0d cycles", extra);
    check(A_ID, 1'b0, 32'd0, -1, WAITS_CHIP, 1'b0, CHIP_ID, "ID after a cut STOP");
    check(A_SPY_STATUS, 1'b0, 32'd0, -1, WAITS_INSTANCE, 1'b0, 32'd0, "SPY_STATUS after cut STOP");

    // SPY_DATA read cut in its first access cycle, then a chip register
    cut_by_apb_reset(A_SPY_DATA, 1'b0, 32'd0, WAITS_SPY_DATA, 1, 1, extra);
    if (extra != 2) $fatal(1, "SPY_DATA read cut in access cycle 1 holds %0d cycles", extra);
    check(A_ID, 1'b0, 32'd0, -1, WAITS_CHIP + extra, 1'b0, CHIP_ID, "ID after a cut SPY_DATA read");

    // rst_n in the second cycle of the held transfer ends the hold in the next
    // cycle, and the transfer then finds the spy reset and idle
    cut_by_apb_reset(A_SPY_CTRL, 1'b1, CMD_PLAY_ONE, WAITS_PLAY, 1, 1, extra);
    check(A_SPY_STATUS, 1'b0, 32'd0, 1, 2 + WAITS_INSTANCE, 1'b0, 32'd0,
          "SPY_STATUS after a cut PLAY and rst_n");
    events_counted = 0;
    check(A_EVENTS, 1'b0, 32'd0, -1, WAITS_INSTANCE, 1'b0, 32'd0, "EVENTS after rst_n");

    $display("TEST PASSED %0d transfers", transfers);
    $finish;
  end

endmodule
`default_nettype wire
