`default_nettype none
`timescale 1ns / 1ps
`include "brm_defs.vh"
// Gate-level reset from an all-X start for one brm_object_lane
module tb_xstart_object_lane;

  localparam integer ResetCycles = 10;
  localparam integer EventPeriod = 60;
  localparam integer WatchEvents = 3;
  localparam integer NStreams = `BRM_N_STREAMS;
  localparam integer NJetControls = 3 + `BRM_FLAG_JET_OVERFLOW + 1;
  localparam integer NTauControls = 3 + `BRM_FLAG_TAU_OVERFLOW + 1;
  localparam integer NControls = NJetControls + NTauControls;
  localparam [`BRM_TAU_CFG_W-1:0] TauDefaults = {
    `BRM_TAU_ISO_REL_DEFAULT,
    `BRM_TAU_STRIP_PHI_DEFAULT,
    `BRM_TAU_STRIP_ETA_DEFAULT,
    `BRM_TAU_ISO_DEFAULT,
    `BRM_TAU_SIGNAL_DEFAULT,
    `BRM_TAU_SEED_DEFAULT
  };

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  reg rst_n = 1'b0;

  wire [`BRM_DATA_W-1:0] tdata;
  wire tvalid;
  wire tlast;
  wire [`BRM_TUSER_W-1:0] tuser;
  wire overflow;
  wire [`BRM_DATA_W-1:0] tau_tdata;
  wire tau_tvalid;
  wire tau_tlast;
  wire [`BRM_TUSER_W-1:0] tau_tuser;
  wire tau_overflow;

  brm_object_lane u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_cand_tdata     ({(NStreams * `BRM_DATA_W) {1'b0}}),
      .s_cand_tvalid    ({NStreams{1'b0}}),
      .s_cand_tlast     ({NStreams{1'b0}}),
      .s_cand_tuser     ({(NStreams * `BRM_TUSER_W) {1'b0}}),
      .s_jet_cfg0       ({`BRM_DEF_JET_CONE, `BRM_DEF_JET_SEED}),
      .s_jet_cfg1       ({`BRM_DEF_JET_CONE, `BRM_DEF_JET_SEED}),
      .s_tau_cfg0       (TauDefaults),
      .s_tau_cfg1       (TauDefaults),
      .m_axis_jet_tdata (tdata),
      .m_axis_jet_tvalid(tvalid),
      .m_axis_jet_tlast (tlast),
      .m_axis_jet_tuser (tuser),
      .ev_jet_overflow  (overflow),
      .m_axis_tau_tdata (tau_tdata),
      .m_axis_tau_tvalid(tau_tvalid),
      .m_axis_tau_tlast (tau_tlast),
      .m_axis_tau_tuser (tau_tuser),
      .ev_tau_overflow  (tau_overflow)
  );

  // TVALID, TLAST, the candidate flags and overflow bit of TUSER (bits 42:32)
  // and the overflow strobe, of the jet and the tau stream
  wire [NControls-1:0] controls = {
    tvalid,
    tlast,
    tuser[`BRM_FLAG_JET_OVERFLOW+32:32],
    overflow,
    tau_tvalid,
    tau_tlast,
    tau_tuser[`BRM_FLAG_TAU_OVERFLOW+32:32],
    tau_overflow
  };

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
