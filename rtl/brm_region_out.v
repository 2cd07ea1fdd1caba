`include "brm_defs.vh"

// Crosspoints, concentrator and truncating store of one region and object type
module brm_region_out #(
    parameter integer N_XP  = `BRM_N_TRK_LINKS,
    parameter integer N_SEL = `BRM_CONC_TRK,
    parameter integer CAP   = `BRM_CAP_TRK,
    parameter integer CNT_W = 5
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [                N_XP-1:0] s_xp_push,
    input  wire [N_XP*(`BRM_ROBJ_W+1)-1:0] s_xp_data,
    output wire [                N_XP-1:0] m_xp_pop,
    input  wire                            s_close,
    input  wire                            s_bank_pop,
    output wire [     CAP*`BRM_ROBJ_W-1:0] m_bank,
    output wire [               CNT_W-1:0] m_bank_cnt,
    output wire [         `BRM_DROP_W-1:0] m_drops,
    output wire                            m_overrun_next,
    output wire [         `BRM_LATE_W-1:0] m_late_drops
);

  localparam integer XP_W = `BRM_ROBJ_W + 1;

  wire [             N_XP-1:0] head_valid;
  wire [        N_XP*XP_W-1:0] head_data;
  wire [            N_SEL-1:0] bundle_valid;
  wire [N_SEL*`BRM_ROBJ_W-1:0] bundle_data;
  wire                         bundle_complete;
  wire                         store_full;

  genvar x;
  generate
    for (x = 0; x < N_XP; x = x + 1) begin : g_xp
      brm_crosspoint #(
          .WIDTH(XP_W),
          .DEPTH(`BRM_XP_DEPTH)
      ) u_xp (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_xp_push[x]),
          .s_data (s_xp_data[x*XP_W+:XP_W]),
          .m_valid(head_valid[x]),
          .m_data (head_data[x*XP_W+:XP_W]),
          .m_pop  (m_xp_pop[x])
      );
    end
  endgenerate

  brm_concentrator #(
      .N_XP (N_XP),
      .N_SEL(N_SEL)
  ) u_conc (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_head_valid(head_valid),
      .s_head_data (head_data),
      .m_pop       (m_xp_pop),
      .s_full      (store_full),
      .m_valid     (bundle_valid),
      .m_data      (bundle_data),
      .m_complete  (bundle_complete)
  );

  brm_trunc_store #(
      .CAP  (CAP),
      .CNT_W(CNT_W),
      .N_IN (N_SEL)
  ) u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (bundle_valid),
      .s_data        (bundle_data),
      .s_complete    (bundle_complete),
      .m_full        (store_full),
      .s_close       (s_close),
      .s_bank_pop    (s_bank_pop),
      .m_bank        (m_bank),
      .m_bank_cnt    (m_bank_cnt),
      .m_drops       (m_drops),
      .m_overrun_next(m_overrun_next),
      .m_late_drops  (m_late_drops)
  );

endmodule
