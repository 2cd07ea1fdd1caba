`timescale 1ns / 1ps
`include "brm_defs.vh"
// Gate-level reset from an all-X start for every distinct module of the brm_regionizer netlist
module tb_xstart_regionizer;

  localparam integer ResetCycles = 10;
  localparam integer EventPeriod = 60;
  localparam integer WatchEvents = 3;
  localparam integer NLinks = `BRM_N_OBJ_LINKS;
  localparam integer NRegions = `BRM_N_REGIONS;
  localparam integer XpW = `BRM_ROBJ_W + 1;
  localparam integer NPops = `BRM_N_TRK_LINKS + `BRM_N_CLU_LINKS + `BRM_N_MU_LINKS;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  reg rst_n = 1'b0;

  // Ingress of every link, with no objects and no crosspoint pops. Each link's
  // ingress is a module of its own in the netlist, because LINK sets its
  // region constants, so the names here are the netlist's.
  wire [NLinks*NRegions-1:0] xp_push;
  wire [NLinks*NRegions-1:0] xp_core;
  wire [NLinks*XpW-1:0] xp_data;

`define XSTART_INGRESS(module_name, link) \
  module_name u_ingress_``link ( \
      .clk        (clk), \
      .rst_n      (rst_n), \
      .s_obj_valid(1'b0), \
      .s_obj_data ({`BRM_PAYLOAD_W{1'b0}}), \
      .s_obj_pos  ({`BRM_POS_W{1'b0}}), \
      .s_obj_mask ({NRegions{1'b0}}), \
      .s_obj_core (5'd0), \
      .s_eoe      (1'b0), \
      .m_xp_push  (xp_push[link*NRegions+:NRegions]), \
      .m_xp_data  (xp_data[link*XpW+:XpW]), \
      .m_xp_core  (xp_core[link*NRegions+:NRegions]), \
      .s_xp_pop   ({NRegions{1'b0}}) \
  );

  `XSTART_INGRESS(brm_ingress, 0)
  `XSTART_INGRESS(brm_ingress_p2, 1)
  `XSTART_INGRESS(brm_ingress_p3, 2)
  `XSTART_INGRESS(brm_ingress_p4, 3)
  `XSTART_INGRESS(brm_ingress_p5, 4)
  `XSTART_INGRESS(brm_ingress_p6, 5)
  `XSTART_INGRESS(brm_ingress_p7, 6)
  `XSTART_INGRESS(brm_ingress_p8, 7)
  `XSTART_INGRESS(brm_ingress_p9, 8)
  `XSTART_INGRESS(brm_ingress_p10, 9)
  `XSTART_INGRESS(brm_ingress_p11, 10)
  `XSTART_INGRESS(brm_ingress_p12, 11)
  `XSTART_INGRESS(brm_ingress_p13, 12)
  `XSTART_INGRESS(brm_ingress_p14, 13)
  `XSTART_INGRESS(brm_ingress_p15, 14)
  `XSTART_INGRESS(brm_ingress_p16, 15)
  `XSTART_INGRESS(brm_ingress_p17, 16)
  `XSTART_INGRESS(brm_ingress_p18, 17)
  `XSTART_INGRESS(brm_ingress_p19, 18)
  `XSTART_INGRESS(brm_ingress_p20, 19)

  `undef XSTART_INGRESS

  // Region outputs of the three object types, with no crosspoint pushes. All
  // 18 regions share these three modules.
  wire [NPops-1:0] xp_pop;
  wire [`BRM_CAP_TRK*`BRM_ROBJ_W-1:0] bank_trk;
  wire [`BRM_CAP_CLU*`BRM_ROBJ_W-1:0] bank_clu;
  wire [`BRM_CAP_MU*`BRM_ROBJ_W-1:0] bank_mu;
  wire [4:0] trk_cnt;
  wire [4:0] clu_cnt;
  wire [2:0] mu_cnt;
  wire [3*`BRM_DROP_W-1:0] drops;
  wire [3*`BRM_LATE_W-1:0] late_drops;
  wire [2:0] overrun;

  brm_region_out u_trk (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_xp_push   ({`BRM_N_TRK_LINKS{1'b0}}),
      .s_xp_data   ({(`BRM_N_TRK_LINKS * XpW) {1'b0}}),
      .m_xp_pop    (xp_pop[0+:`BRM_N_TRK_LINKS]),
      .s_close     (1'b0),
      .s_bank_pop  (1'b0),
      .m_bank      (bank_trk),
      .m_bank_cnt  (trk_cnt),
      .m_drops     (drops[0+:`BRM_DROP_W]),
      .m_overrun   (overrun[0]),
      .m_late_drops(late_drops[0+:`BRM_LATE_W])
  );

  brm_region_out_p2 u_clu (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_xp_push   ({`BRM_N_CLU_LINKS{1'b0}}),
      .s_xp_data   ({(`BRM_N_CLU_LINKS * XpW) {1'b0}}),
      .m_xp_pop    (xp_pop[`BRM_N_TRK_LINKS+:`BRM_N_CLU_LINKS]),
      .s_close     (1'b0),
      .s_bank_pop  (1'b0),
      .m_bank      (bank_clu),
      .m_bank_cnt  (clu_cnt),
      .m_drops     (drops[`BRM_DROP_W+:`BRM_DROP_W]),
      .m_overrun   (overrun[1]),
      .m_late_drops(late_drops[`BRM_LATE_W+:`BRM_LATE_W])
  );

  brm_region_out_p3 u_mu (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_xp_push   ({`BRM_N_MU_LINKS{1'b0}}),
      .s_xp_data   ({(`BRM_N_MU_LINKS * XpW) {1'b0}}),
      .m_xp_pop    (xp_pop[`BRM_N_TRK_LINKS+`BRM_N_CLU_LINKS+:`BRM_N_MU_LINKS]),
      .s_close     (1'b0),
      .s_bank_pop  (1'b0),
      .m_bank      (bank_mu),
      .m_bank_cnt  (mu_cnt),
      .m_drops     (drops[2*`BRM_DROP_W+:`BRM_DROP_W]),
      .m_overrun   (overrun[2]),
      .m_late_drops(late_drops[2*`BRM_LATE_W+:`BRM_LATE_W])
  );

  // Crosspoint pushes and pops are the control outputs. The core flags travel
  // with a push, and the banks, their counts and the drop and overrun figures
  // are data of a bank or report.
  wire [NLinks*NRegions+NPops-1:0] controls = {xp_push, xp_pop};

  integer cycle;
  integer failures;

  task check;
    input [8*16-1:0] phase;
    begin
      if (^controls === 1'bx) begin
        failures = failures + 1;
        if (failures <= 10)
          $display("FAIL %0s cycle %0d: pushes %b pops %b", phase, cycle, xp_push, xp_pop);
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
               $bits(controls), ResetCycles, WatchEvents * EventPeriod);
    else $display("TEST FAILED xstart: %0d samples with X or Z", failures);
    $finish;
  end

endmodule
