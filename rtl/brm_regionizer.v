`include "brm_defs.vh"

// Regionizer: a filter and ingress queue per link, a crosspoint per link and
// region, and per region and object type a concentrator and truncating store.
// Track links feed only track crosspoints, and likewise for clusters and muons.
// The close pulse hands each store's oldest closed bank to the region pipelines.
// Every ingress queue and region output registers its own copy of the reset
// request, and every region output its own copy of the close and bank pop
// strobes, so these inputs come one cycle ahead of the cycle they act in.
module brm_regionizer #(
    parameter integer N_REGIONS = `BRM_N_REGIONS
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [                  `BRM_N_OBJ_LINKS-1:0] s_obj_valid,
    input  wire [   `BRM_N_OBJ_LINKS*`BRM_PAYLOAD_W-1:0] s_obj_data,
    input  wire [       `BRM_N_OBJ_LINKS*`BRM_POS_W-1:0] s_obj_pos,
    input  wire [                  `BRM_N_OBJ_LINKS-1:0] s_eoe,
    input  wire                                          close,
    output wire                                          rpt_valid,
    output wire [                         N_REGIONS-1:0] rpt_overrun,
    output wire [           N_REGIONS*3*`BRM_DROP_W-1:0] rpt_drops,
    output wire [           N_REGIONS*3*`BRM_LATE_W-1:0] rpt_late_drops,
    output wire [N_REGIONS*`BRM_CAP_TRK*`BRM_ROBJ_W-1:0] m_bank_trk,
    output wire [N_REGIONS*`BRM_CAP_CLU*`BRM_ROBJ_W-1:0] m_bank_clu,
    output wire [ N_REGIONS*`BRM_CAP_MU*`BRM_ROBJ_W-1:0] m_bank_mu,
    output wire [                       N_REGIONS*5-1:0] m_bank_trk_cnt,
    output wire [                       N_REGIONS*5-1:0] m_bank_clu_cnt,
    output wire [                       N_REGIONS*3-1:0] m_bank_mu_cnt,
    input  wire [                         N_REGIONS-1:0] s_bank_pop
);

  localparam integer NL = `BRM_N_OBJ_LINKS;
  localparam integer NR = N_REGIONS;
  localparam integer NT = `BRM_N_TRK_LINKS;
  localparam integer NC = `BRM_N_CLU_LINKS;
  localparam integer NM = `BRM_N_MU_LINKS;
  localparam integer W = `BRM_ROBJ_W;
  localparam integer XP_W = W + 1;
  localparam integer DROP_W = `BRM_DROP_W;
  localparam integer LATE_W = `BRM_LATE_W;
  localparam integer TRK_CNT_W = 5;
  localparam integer CLU_CNT_W = 5;
  localparam integer MU_CNT_W = 3;
  localparam integer TYPE_TRK = 0;
  localparam integer TYPE_CLU = 1;
  localparam integer TYPE_MU = 2;

  wire [  NL*NR-1:0] xp_push;
  wire [  NL*NR-1:0] xp_core;
  wire [  NL*NR-1:0] xp_pop;
  wire [NL*XP_W-1:0] link_data;

  // Filters and ingress queues
  genvar l;
  genvar r;
  generate
    for (l = 0; l < NL; l = l + 1) begin : g_link
      localparam integer DEPTH = (l >= NT + NC) ? `BRM_INGRESS_MU_DEPTH : `BRM_INGRESS_DEPTH;

      wire [`BRM_PAYLOAD_W-1:0] payload = s_obj_data[l*`BRM_PAYLOAD_W+:`BRM_PAYLOAD_W];
      // Below 18 regions the ingress takes the first bits of the mask, and an
      // object outside them leaves there. That size is only synthesized for
      // gate-level simulation.
      wire [`BRM_N_REGIONS-1:0] mask;
      wire [4:0] core;

      brm_region_filter u_filter (
          .s_eta ($signed(payload[`BRM_OBJ_ETA])),
          .s_phi ($signed(payload[`BRM_OBJ_PHI])),
          .m_mask(mask),
          .m_core(core)
      );

      wire ingress_rst_n;

      brm_reset_copy u_reset (
          .clk    (clk),
          .s_rst_n(rst_n),
          .m_rst_n(ingress_rst_n)
      );

      brm_ingress #(
          .LINK     (l),
          .DEPTH    (DEPTH),
          .N_REGIONS(NR),
          .REGION_W (5),
          .XP_DEPTH (`BRM_XP_DEPTH)
      ) u_ingress (
          .clk        (clk),
          .rst_n      (ingress_rst_n),
          .s_obj_valid(s_obj_valid[l]),
          .s_obj_data (payload),
          .s_obj_pos  (s_obj_pos[l*`BRM_POS_W+:`BRM_POS_W]),
          .s_obj_mask (mask[NR-1:0]),
          .s_obj_core (core),
          .s_eoe      (s_eoe[l]),
          .m_xp_push  (xp_push[l*NR+:NR]),
          .m_xp_data  (link_data[l*XP_W+:XP_W]),
          .m_xp_core  (xp_core[l*NR+:NR]),
          .s_xp_pop   (xp_pop[l*NR+:NR])
      );
    end
  endgenerate

  // Report strobe, our own copy of the close. It leads the report fields
  // (overruns and drops) by a cycle, like every strobe of the schedule.
  wire report_rst_n;

  brm_reset_copy u_report_reset (
      .clk    (clk),
      .s_rst_n(rst_n),
      .m_rst_n(report_rst_n)
  );

  brm_strobe_copy #(
      .WIDTH(1)
  ) u_report (
      .clk   (clk),
      .rst_n (report_rst_n),
      .s_data(close),
      .m_data(rpt_valid)
  );

  // Region outputs
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_region
      wire [NT-1:0] trk_push;
      wire [NT*XP_W-1:0] trk_data;
      wire [NT-1:0] trk_pop;
      wire [NC-1:0] clu_push;
      wire [NC*XP_W-1:0] clu_data;
      wire [NC-1:0] clu_pop;
      wire [NM-1:0] mu_push;
      wire [NM*XP_W-1:0] mu_data;
      wire [NM-1:0] mu_pop;
      wire [2:0] overrun_next;
      wire trk_rst_n;
      wire clu_rst_n;
      wire mu_rst_n;
      wire trk_close;
      wire clu_close;
      wire mu_close;
      wire trk_bank_pop;
      wire clu_bank_pop;
      wire mu_bank_pop;

      for (l = 0; l < NL; l = l + 1) begin : g_tap
        wire [XP_W-1:0] tap = {link_data[l*XP_W+W], xp_core[l*NR+r], link_data[l*XP_W+:W-1]};
        if (l < NT) begin : g_trk
          assign trk_push[l] = xp_push[l*NR+r];
          assign trk_data[l*XP_W+:XP_W] = tap;
          assign xp_pop[l*NR+r] = trk_pop[l];
        end else if (l < NT + NC) begin : g_clu
          assign clu_push[l-NT] = xp_push[l*NR+r];
          assign clu_data[(l-NT)*XP_W+:XP_W] = tap;
          assign xp_pop[l*NR+r] = clu_pop[l-NT];
        end else begin : g_mu
          assign mu_push[l-NT-NC] = xp_push[l*NR+r];
          assign mu_data[(l-NT-NC)*XP_W+:XP_W] = tap;
          assign xp_pop[l*NR+r] = mu_pop[l-NT-NC];
        end
      end

      // One reset and one strobe copy per region output
      brm_reset_copy u_trk_reset (
          .clk    (clk),
          .s_rst_n(rst_n),
          .m_rst_n(trk_rst_n)
      );

      brm_reset_copy u_clu_reset (
          .clk    (clk),
          .s_rst_n(rst_n),
          .m_rst_n(clu_rst_n)
      );

      brm_reset_copy u_mu_reset (
          .clk    (clk),
          .s_rst_n(rst_n),
          .m_rst_n(mu_rst_n)
      );

      brm_strobe_copy #(
          .WIDTH(2)
      ) u_trk_strobes (
          .clk   (clk),
          .rst_n (trk_rst_n),
          .s_data({close, s_bank_pop[r]}),
          .m_data({trk_close, trk_bank_pop})
      );

      brm_strobe_copy #(
          .WIDTH(2)
      ) u_clu_strobes (
          .clk   (clk),
          .rst_n (clu_rst_n),
          .s_data({close, s_bank_pop[r]}),
          .m_data({clu_close, clu_bank_pop})
      );

      brm_strobe_copy #(
          .WIDTH(2)
      ) u_mu_strobes (
          .clk   (clk),
          .rst_n (mu_rst_n),
          .s_data({close, s_bank_pop[r]}),
          .m_data({mu_close, mu_bank_pop})
      );

      brm_region_out #(
          .N_XP (NT),
          .N_SEL(`BRM_CONC_TRK),
          .CAP  (`BRM_CAP_TRK),
          .CNT_W(TRK_CNT_W)
      ) u_trk (
          .clk           (clk),
          .rst_n         (trk_rst_n),
          .s_xp_push     (trk_push),
          .s_xp_data     (trk_data),
          .m_xp_pop      (trk_pop),
          .s_close       (trk_close),
          .s_bank_pop    (trk_bank_pop),
          .m_bank        (m_bank_trk[r*`BRM_CAP_TRK*W+:`BRM_CAP_TRK*W]),
          .m_bank_cnt    (m_bank_trk_cnt[r*TRK_CNT_W+:TRK_CNT_W]),
          .m_drops       (rpt_drops[(3*r+TYPE_TRK)*DROP_W+:DROP_W]),
          .m_overrun_next(overrun_next[TYPE_TRK]),
          .m_late_drops  (rpt_late_drops[(3*r+TYPE_TRK)*LATE_W+:LATE_W])
      );

      brm_region_out #(
          .N_XP (NC),
          .N_SEL(`BRM_CONC_CLU),
          .CAP  (`BRM_CAP_CLU),
          .CNT_W(CLU_CNT_W)
      ) u_clu (
          .clk           (clk),
          .rst_n         (clu_rst_n),
          .s_xp_push     (clu_push),
          .s_xp_data     (clu_data),
          .m_xp_pop      (clu_pop),
          .s_close       (clu_close),
          .s_bank_pop    (clu_bank_pop),
          .m_bank        (m_bank_clu[r*`BRM_CAP_CLU*W+:`BRM_CAP_CLU*W]),
          .m_bank_cnt    (m_bank_clu_cnt[r*CLU_CNT_W+:CLU_CNT_W]),
          .m_drops       (rpt_drops[(3*r+TYPE_CLU)*DROP_W+:DROP_W]),
          .m_overrun_next(overrun_next[TYPE_CLU]),
          .m_late_drops  (rpt_late_drops[(3*r+TYPE_CLU)*LATE_W+:LATE_W])
      );

      brm_region_out #(
          .N_XP (NM),
          .N_SEL(`BRM_CONC_MU),
          .CAP  (`BRM_CAP_MU),
          .CNT_W(MU_CNT_W)
      ) u_mu (
          .clk           (clk),
          .rst_n         (mu_rst_n),
          .s_xp_push     (mu_push),
          .s_xp_data     (mu_data),
          .m_xp_pop      (mu_pop),
          .s_close       (mu_close),
          .s_bank_pop    (mu_bank_pop),
          .m_bank        (m_bank_mu[r*`BRM_CAP_MU*W+:`BRM_CAP_MU*W]),
          .m_bank_cnt    (m_bank_mu_cnt[r*MU_CNT_W+:MU_CNT_W]),
          .m_drops       (rpt_drops[(3*r+TYPE_MU)*DROP_W+:DROP_W]),
          .m_overrun_next(overrun_next[TYPE_MU]),
          .m_late_drops  (rpt_late_drops[(3*r+TYPE_MU)*LATE_W+:LATE_W])
      );

      // Report overrun. The flop takes the OR of the next values of the three
      // store flags and has no reset, like them, so it always equals the OR of
      // the flags and the port leaves the regionizer from a flop.
      reg overrun_reg;

      always @(posedge clk) begin
        overrun_reg <= |overrun_next;
      end

      assign rpt_overrun[r] = overrun_reg;
    end
  endgenerate

endmodule
