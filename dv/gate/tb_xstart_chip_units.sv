`default_nettype none
`timescale 1ns / 1ps
`include "brm_defs.vh"
// Gate-level reset from an all-X start for the chip-level units
module tb_xstart_chip_units;

  localparam integer ResetCycles = 10;
  localparam integer EventPeriod = 60;
  localparam integer WatchEvents = 3;
  localparam integer NOut = `BRM_N_INST * `BRM_N_STREAMS;
  localparam integer NLinks = `BRM_N_LANES * `BRM_N_LINKS;
  localparam integer NInstLinks = `BRM_N_INST * `BRM_N_LINKS;
  localparam integer TuserW = `BRM_TUSER_W;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  reg rst_n = 1'b0;
  reg presetn = 1'b0;

  // Distributor
  wire [NLinks-1:0] link_tready;
  wire [NInstLinks*`BRM_DATA_W-1:0] inst_tdata;
  wire [NInstLinks-1:0] inst_tvalid;
  wire [NInstLinks-1:0] inst_tlast;
  wire [`BRM_N_SLOTS-1:0] evt_valid;
  wire [`BRM_N_SLOTS*`BRM_ID_W-1:0] evt_id;
  wire [`BRM_N_SLOTS*`BRM_OFFSET_W-1:0] evt_offset;
  wire [`BRM_N_SLOTS-1:0] sched_valid;
  wire [`BRM_N_SLOTS*`BRM_ID_W-1:0] sched_id;
  wire [`BRM_N_SLOTS*`BRM_OFFSET_W-1:0] sched_offset;
  wire tm_error;
  wire [6:0] discard_cnt;

  brm_tm_distributor u_distributor (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_link_tdata ({(NLinks * `BRM_DATA_W) {1'b0}}),
      .s_axis_link_tvalid({NLinks{1'b0}}),
      .s_axis_link_tlast ({NLinks{1'b0}}),
      .s_axis_link_tready(link_tready),
      .m_link_tdata      (inst_tdata),
      .m_link_tvalid     (inst_tvalid),
      .m_link_tlast      (inst_tlast),
      .m_evt_valid       (evt_valid),
      .m_evt_id          (evt_id),
      .m_evt_offset      (evt_offset),
      .m_sched_valid     (sched_valid),
      .m_sched_id        (sched_id),
      .m_sched_offset    (sched_offset),
      .ev_tm_error       (tm_error),
      .ev_discard_cnt    (discard_cnt)
  );

  // Collector, with the instances quiet
  wire [NOut*`BRM_DATA_W-1:0] cand_tdata;
  wire [NOut-1:0] cand_tvalid;
  wire [NOut-1:0] cand_tlast;
  wire [NOut*TuserW-1:0] cand_tuser;
  wire subst;
  wire order_error;

  brm_tm_collector u_collector (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_sched_valid     ({`BRM_N_SLOTS{1'b0}}),
      .s_sched_id        ({(`BRM_N_SLOTS * `BRM_ID_W) {1'b0}}),
      .s_sched_offset    ({(`BRM_N_SLOTS * `BRM_OFFSET_W) {1'b0}}),
      .s_cand_tdata      ({(NOut * `BRM_DATA_W) {1'b0}}),
      .s_cand_tvalid     ({NOut{1'b0}}),
      .s_cand_tlast      ({NOut{1'b0}}),
      .s_cand_tuser      ({(NOut * TuserW) {1'b0}}),
      .m_axis_cand_tdata (cand_tdata),
      .m_axis_cand_tvalid(cand_tvalid),
      .m_axis_cand_tlast (cand_tlast),
      .m_axis_cand_tuser (cand_tuser),
      .ev_subst          (subst),
      .ev_order_error    (order_error)
  );

  // Register block, with the instances idle
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [`BRM_N_INST-1:0] reg_wr;
  wire [`BRM_N_INST-1:0] reg_rd;
  wire [`BRM_REG_ADDR_W-1:0] reg_addr;
  wire [31:0] reg_wdata;
  wire [3:0] reg_strb;
  wire commit_req;
  wire [`BRM_N_INST-1:0] soft_reset;
  wire [`BRM_N_INST-1:0] cnt_clear;

  brm_csr u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .presetn        (presetn),
      .s_apb_paddr    (16'd0),
      .s_apb_psel     (1'b0),
      .s_apb_penable  (1'b0),
      .s_apb_pwrite   (1'b0),
      .s_apb_pwdata   (32'd0),
      .s_apb_pstrb    (4'd0),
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
      .s_reg_rdata    ({(`BRM_N_INST * 32) {1'b0}}),
      .s_reg_ready    ({`BRM_N_INST{1'b0}}),
      .s_reg_error    ({`BRM_N_INST{1'b0}}),
      .m_commit_req   (commit_req),
      .s_commit_ack   ({`BRM_N_INST{1'b0}}),
      .m_soft_reset   (soft_reset),
      .m_cnt_clear    (cnt_clear),
      .ev_inst_flagged({`BRM_N_INST{1'b0}}),
      .ev_tm_error    (tm_error),
      .ev_subst       (subst),
      .ev_order_error (order_error),
      .ev_discard_cnt (discard_cnt),
      .ev_jet_overflow('0),
      .ev_tau_overflow('0)
  );

  // Control outputs: every TVALID, TLAST and TREADY, the TUSER flags
  // (bits 41:32), the event and schedule strobes, the error events, PREADY,
  // PSLVERR, irq and the register strobes to the instances
  reg [NOut*10-1:0] flags;
  integer stream;
  always @* begin
    for (stream = 0; stream < NOut; stream = stream + 1) begin
      flags[stream*10+:10] = cand_tuser[stream*TuserW+32+:10];
    end
  end

  wire [NLinks+2*NInstLinks+2*`BRM_N_SLOTS+1+7-1:0] distributor_controls = {
    link_tready, inst_tvalid, inst_tlast, evt_valid, sched_valid, tm_error, discard_cnt
  };
  wire [NOut*12+2-1:0] collector_controls = {cand_tvalid, cand_tlast, flags, subst, order_error};
  wire [3+5*`BRM_N_INST-1:0] csr_controls = {
    pready, pslverr, irq, reg_wr, reg_rd, commit_req, soft_reset, cnt_clear
  };

  integer cycle;
  integer failures;

  task check;
    input [8*16-1:0] phase;
    begin
      if (^{distributor_controls, collector_controls, csr_controls} === 1'bx) begin
        failures = failures + 1;
        if (failures <= 10)
          $display("FAIL %0s cycle %0d: distributor %b collector %b csr %b", phase, cycle,
                   distributor_controls, collector_controls, csr_controls);
      end
    end
  endtask

  initial begin
    failures = 0;
    cycle = 0;

    // Datapath and APB resets held low together, inputs idle
    repeat (ResetCycles) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    #0.5 check("end of reset");

    @(negedge clk);
    rst_n = 1'b1;
    presetn = 1'b1;

    repeat (WatchEvents * EventPeriod) begin
      @(posedge clk);
      cycle = cycle + 1;
      #0.5 check("after reset");
    end

    if (failures == 0)
      $display("TEST PASSED xstart: %0d control bits known at the end of %0d reset cycles and for %0d cycles after",
               $bits(distributor_controls) + $bits(collector_controls) + $bits(csr_controls),
               ResetCycles, WatchEvents * EventPeriod);
    else $display("TEST FAILED xstart: %0d samples with X or Z", failures);
    $finish;
  end

endmodule
`default_nettype wire
