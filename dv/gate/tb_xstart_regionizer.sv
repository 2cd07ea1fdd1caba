`default_nettype none
`timescale 1ns / 1ps
`include "brm_defs.vh"
// Gate-level reset from an all-X start for the regionizer of three regions
module tb_xstart_regionizer;

  localparam integer ResetCycles = 10;
  localparam integer EventPeriod = 60;
  localparam integer WatchEvents = 3;
  localparam integer NLinks = `BRM_N_OBJ_LINKS;
  localparam integer LateW = `BRM_LATE_W;

  // Must match the N_REGIONS of brm_regionizer.gate in syn/units.txt
  localparam integer NRegions = 3;

  // Event schedule after reset, in cycles of each event period
  localparam integer MarkerCycle = 10;
  localparam integer CloseCycle = 40;
  localparam integer PopCycle = 50;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  reg rst_n = 1'b0;
  reg [NLinks-1:0] eoe = {NLinks{1'b0}};
  reg close = 1'b0;
  reg [NRegions-1:0] bank_pop = {NRegions{1'b0}};

  wire rpt_valid;
  wire [NRegions-1:0] rpt_overrun;
  wire [NRegions*3*`BRM_DROP_W-1:0] rpt_drops;
  wire [NRegions*3*LateW-1:0] rpt_late_drops;
  wire [NRegions*`BRM_CAP_TRK*`BRM_ROBJ_W-1:0] bank_trk;
  wire [NRegions*`BRM_CAP_CLU*`BRM_ROBJ_W-1:0] bank_clu;
  wire [NRegions*`BRM_CAP_MU*`BRM_ROBJ_W-1:0] bank_mu;
  wire [NRegions*5-1:0] bank_trk_cnt;
  wire [NRegions*5-1:0] bank_clu_cnt;
  wire [NRegions*3-1:0] bank_mu_cnt;

  // Events of close markers only, so that every region output completes,
  // closes and pops a bank of its own
  brm_regionizer u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_obj_valid   ({NLinks{1'b0}}),
      .s_obj_data    ({(NLinks * `BRM_PAYLOAD_W) {1'b0}}),
      .s_obj_pos     ({(NLinks * `BRM_POS_W) {1'b0}}),
      .s_eoe         (eoe),
      .close         (close),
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
      .s_bank_pop    (bank_pop)
  );

  // The report strobe and the late drop counts, which the counters add every
  // cycle, are checked in every cycle. The overrun flags, drop counts and bank
  // counts are data of a report and are checked in the cycle after each strobe.
  wire [NRegions*3*LateW:0] controls = {rpt_valid, rpt_late_drops};
  wire [NRegions*(1+3*`BRM_DROP_W+13)-1:0] report = {
    rpt_overrun, rpt_drops, bank_trk_cnt, bank_clu_cnt, bank_mu_cnt
  };

  integer cycle;
  integer failures;
  integer reports;
  reg report_due;

  task check;
    input [8*16-1:0] phase;
    begin
      if (^controls === 1'bx) begin
        failures = failures + 1;
        if (failures <= 10)
          $display("FAIL %0s cycle %0d: rpt_valid %b late drops %b", phase, cycle, rpt_valid,
                   rpt_late_drops);
      end
      if (report_due) begin
        reports = reports + 1;
        if (^report === 1'bx) begin
          failures = failures + 1;
          if (failures <= 10)
            $display("FAIL report at cycle %0d: overrun %b drops %b counts %b %b %b", cycle,
                     rpt_overrun, rpt_drops, bank_trk_cnt, bank_clu_cnt, bank_mu_cnt);
        end
      end
      report_due = rpt_valid === 1'b1;
    end
  endtask

  // Inputs change at the falling edge
  integer offset;

  initial begin
    failures = 0;
    reports = 0;
    report_due = 1'b0;
    cycle = 0;

    repeat (ResetCycles) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    #0.5 check("end of reset");

    @(negedge clk);
    rst_n = 1'b1;

    repeat (WatchEvents) begin
      for (offset = 0; offset < EventPeriod; offset = offset + 1) begin
        @(posedge clk);
        cycle = cycle + 1;
        #0.5 check("after reset");
        @(negedge clk);
        eoe = (offset == MarkerCycle) ? {NLinks{1'b1}} : {NLinks{1'b0}};
        close = offset == CloseCycle;
        bank_pop = (offset == PopCycle) ? {NRegions{1'b1}} : {NRegions{1'b0}};
      end
    end

    if (reports != WatchEvents) begin
      failures = failures + 1;
      $display("FAIL %0d reports for %0d closes", reports, WatchEvents);
    end

    if (failures == 0)
      $display("TEST PASSED xstart: %0d control bits known at the end of %0d reset cycles and for %0d cycles after, and %0d report bits in each of %0d reports",
               $bits(controls), ResetCycles, WatchEvents * EventPeriod, $bits(report), reports);
    else $display("TEST FAILED xstart: %0d samples with X or Z", failures);
    $finish;
  end

endmodule
`default_nettype wire
