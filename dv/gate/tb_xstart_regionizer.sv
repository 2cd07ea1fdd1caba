`timescale 1ns / 1ps
`include "brm_defs.vh"
// Gate-level reset from an all-X start for brm_regionizer
module tb_xstart_regionizer;

  localparam integer ResetCycles = 10;
  localparam integer EventPeriod = 60;
  localparam integer WatchEvents = 3;
  localparam integer NRegions = `BRM_N_REGIONS;
  localparam integer NControls = 1;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  reg rst_n = 1'b0;

  wire rpt_valid;
  wire [NRegions-1:0] rpt_overrun;
  wire [NRegions*3*`BRM_DROP_W-1:0] rpt_drops;
  wire [NRegions*3*`BRM_LATE_W-1:0] rpt_late_drops;
  wire [NRegions*`BRM_CAP_TRK*`BRM_ROBJ_W-1:0] bank_trk;
  wire [NRegions*`BRM_CAP_CLU*`BRM_ROBJ_W-1:0] bank_clu;
  wire [NRegions*`BRM_CAP_MU*`BRM_ROBJ_W-1:0] bank_mu;
  wire [NRegions*5-1:0] bank_trk_cnt;
  wire [NRegions*5-1:0] bank_clu_cnt;
  wire [NRegions*3-1:0] bank_mu_cnt;

  brm_regionizer u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_obj_valid   ({`BRM_N_OBJ_LINKS{1'b0}}),
      .s_obj_data    ({(`BRM_N_OBJ_LINKS * `BRM_PAYLOAD_W) {1'b0}}),
      .s_obj_pos     ({(`BRM_N_OBJ_LINKS * `BRM_POS_W) {1'b0}}),
      .s_eoe         ({`BRM_N_OBJ_LINKS{1'b0}}),
      .close         (1'b0),
      .rpt_valid     (rpt_valid),
      .rpt_overrun   (rpt_overrun),
      .rpt_drops     (rpt_drops),
      .rpt_late_drops(rpt_late_drops),
      .m_bank_trk    (bank_trk),
      .m_bank_clu    (bank_clu),
      .m_bank_mu     (bank_mu),
      .m_bank_trk_cnt(bank_trk_cnt),
      .m_bank_clu_cnt(bank_clu_cnt),
      .m_bank_mu_cnt (bank_mu_cnt),
      .s_bank_pop    ({NRegions{1'b0}})
  );

  // The report strobe is the only control output. The bank counts and the
  // overrun and drop flags are data of a bank or report and have no reset.
  wire [NControls-1:0] controls = rpt_valid;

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
