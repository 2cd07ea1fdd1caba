`default_nettype none
`timescale 1ns / 1ps
`include "brm_defs.vh"
// Gate-level reset from an all-X start for one brm_region_pipe
module tb_xstart_region_pipe;

  localparam integer ResetCycles = 10;
  localparam integer EventPeriod = 60;
  localparam integer WatchEvents = 3;
  localparam integer NBands = `BRM_N_BANDS;
  localparam integer NControls = 2 + `BRM_FLAGS_W;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  reg rst_n = 1'b0;

  wire [`BRM_DATA_W-1:0] tdata;
  wire tvalid;
  wire tlast;
  wire [`BRM_TUSER_W-1:0] tuser;

  brm_region_pipe u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_bank_trk    ({(NBands * `BRM_CAP_TRK * `BRM_ROBJ_W) {1'b0}}),
      .s_bank_clu    ({(NBands * `BRM_CAP_CLU * `BRM_ROBJ_W) {1'b0}}),
      .s_bank_mu     ({(NBands * `BRM_CAP_MU * `BRM_ROBJ_W) {1'b0}}),
      .s_bank_trk_cnt({(NBands * 5) {1'b0}}),
      .s_bank_clu_cnt({(NBands * 5) {1'b0}}),
      .s_bank_mu_cnt ({(NBands * 3) {1'b0}}),
      .load_start    (1'b0),
      .load_slot     (2'd0),
      .load_ctx      ({`BRM_CTX_W{1'b0}}),
      .load_epoch    (1'b0),
      .load_zpv      ({`BRM_Z0_W{1'b0}}),
      .load_zpv_valid(1'b0),
      .cfg_bank0     ({`BRM_CFG_W{1'b0}}),
      .cfg_bank1     ({`BRM_CFG_W{1'b0}}),
      .out_start     (1'b0),
      .out_ctx       ({`BRM_CTX_W{1'b0}}),
      .out_id        ({`BRM_ID_W{1'b0}}),
      .out_flags     ({`BRM_FLAGS_W{1'b0}}),
      .m_axis_tdata  (tdata),
      .m_axis_tvalid (tvalid),
      .m_axis_tlast  (tlast),
      .m_axis_tuser  (tuser)
  );

  // TVALID, TLAST and the whole TUSER flag field
  wire [NControls-1:0] controls = {tvalid, tlast, tuser[`BRM_TUSER_FLAGS]};

  integer cycle;
  integer failures;

  task check;
    input [8*16-1:0] phase;
    begin
      if (^controls === 1'bx) begin
        failures = failures + 1;
        if (failures <= 10) $display("FAIL %0s cycle %0d: control outputs %b", phase, cycle, controls);
      end
    end
  endtask

  initial begin
    failures = 0;
    cycle = 0;

    repeat (ResetCycles) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    #0.5 check("end of reset");

    @(negedge clk);
    rst_n = 1'b1;

    repeat (WatchEvents * EventPeriod) begin
      @(posedge clk);
      cycle = cycle + 1;
      #0.5 check("after reset");
    end

    if (failures == 0)
      $display("TEST PASSED xstart: %0d control bits known at the end of %0d reset cycles and for %0d cycles after",
               NControls, ResetCycles, WatchEvents * EventPeriod);
    else $display("TEST FAILED xstart: %0d samples with X or Z", failures);
    $finish;
  end

endmodule
`default_nettype wire
