`timescale 1ns / 1ps
`include "brm_defs.vh"
// Gate-level reset from an all-X start for one brm_instance
module tb_xstart_instance;

  localparam integer ResetCycles = 10;
  localparam integer EventPeriod = 60;
  localparam integer WatchEvents = 3;
  localparam integer NStreams = `BRM_N_STREAMS;
  localparam integer TuserW = `BRM_TUSER_W;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  reg rst_n = 1'b0;
  reg cfg_rst_n = 1'b0;
  reg presetn = 1'b0;

  wire [NStreams*`BRM_DATA_W-1:0] cand_tdata;
  wire [NStreams-1:0] cand_tvalid;
  wire [NStreams-1:0] cand_tlast;
  wire [NStreams*TuserW-1:0] cand_tuser;
  wire [31:0] reg_rdata;
  wire reg_ready;
  wire reg_error;
  wire commit_ack;
  wire flagged_event;

  brm_instance u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_rst_n         (cfg_rst_n),
      .presetn           (presetn),
      .s_evt_valid       (1'b0),
      .s_evt_id          ({`BRM_ID_W{1'b0}}),
      .s_evt_slot        ({`BRM_SLOT_W{1'b0}}),
      .s_evt_offset      ({`BRM_OFFSET_W{1'b0}}),
      .s_axis_obj_tdata  ({(`BRM_N_OBJ_LINKS * `BRM_DATA_W) {1'b0}}),
      .s_axis_obj_tvalid ({`BRM_N_OBJ_LINKS{1'b0}}),
      .s_axis_obj_tlast  ({`BRM_N_OBJ_LINKS{1'b0}}),
      .s_axis_vtx_tdata  ({`BRM_DATA_W{1'b0}}),
      .s_axis_vtx_tvalid (1'b0),
      .s_axis_vtx_tlast  (1'b0),
      .m_axis_cand_tdata (cand_tdata),
      .m_axis_cand_tvalid(cand_tvalid),
      .m_axis_cand_tlast (cand_tlast),
      .m_axis_cand_tuser (cand_tuser),
      .s_reg_wr          (1'b0),
      .s_reg_rd          (1'b0),
      .s_reg_addr        ({`BRM_REG_ADDR_W{1'b0}}),
      .s_reg_wdata       (32'd0),
      .s_reg_strb        (4'd0),
      .m_reg_rdata       (reg_rdata),
      .m_reg_ready       (reg_ready),
      .m_reg_error       (reg_error),
      .cfg_commit_req    (1'b0),
      .m_commit_ack      (commit_ack),
      .cnt_clear         (1'b0),
      .m_flagged_event   (flagged_event)
  );

  // Control outputs: TVALID, TLAST, the TUSER flags (bits 41:32) and the
  // register, commit and flag strobes
  function [NStreams*12+4-1:0] controls;
    input dummy;
    integer stream;
    begin
      for (stream = 0; stream < NStreams; stream = stream + 1) begin
        controls[stream*12+:12] = {cand_tvalid[stream], cand_tlast[stream],
                                   cand_tuser[stream*TuserW+32+:10]};
      end
      controls[NStreams*12+:4] = {reg_ready, reg_error, commit_ack, flagged_event};
    end
  endfunction

  integer cycle;
  integer failures;
  reg [NStreams*12+4-1:0] sample;

  task check;
    input [8*16-1:0] phase;
    begin
      sample = controls(1'b0);
      if (^sample === 1'bx) begin
        failures = failures + 1;
        if (failures <= 10) $display("FAIL %0s cycle %0d: control outputs %b", phase, cycle, sample);
      end
    end
  endtask

  initial begin
    failures = 0;
    cycle = 0;

    // All three resets held low, inputs idle
    repeat (ResetCycles) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    #0.5 check("end of reset");

    @(negedge clk);
    rst_n = 1'b1;
    cfg_rst_n = 1'b1;
    presetn = 1'b1;

    repeat (WatchEvents * EventPeriod) begin
      @(posedge clk);
      cycle = cycle + 1;
      #0.5 check("after reset");
    end

    if (failures == 0)
      $display("TEST PASSED xstart: %0d control bits known at the end of %0d reset cycles and for %0d cycles after",
               NStreams * 12 + 4, ResetCycles, WatchEvents * EventPeriod);
    else $display("TEST FAILED xstart: %0d samples with X or Z", failures);
    $finish;
  end

endmodule
