`default_nettype none
`include "brm_defs.vh"
// Region pipeline of sector 0 from the netlist, the others from RTL
module brm_region_pipe #(
    parameter SECTOR = 0
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire [`BRM_N_BANDS*`BRM_CAP_TRK*`BRM_ROBJ_W-1:0] s_bank_trk,
    input  wire [`BRM_N_BANDS*`BRM_CAP_CLU*`BRM_ROBJ_W-1:0] s_bank_clu,
    input  wire [ `BRM_N_BANDS*`BRM_CAP_MU*`BRM_ROBJ_W-1:0] s_bank_mu,
    input  wire [                       `BRM_N_BANDS*5-1:0] s_bank_trk_cnt,
    input  wire [                       `BRM_N_BANDS*5-1:0] s_bank_clu_cnt,
    input  wire [                       `BRM_N_BANDS*3-1:0] s_bank_mu_cnt,
    input  wire                                             load_start,
    input  wire [                                      1:0] load_slot,
    input  wire [                           `BRM_CTX_W-1:0] load_ctx,
    input  wire                                             load_epoch,
    input  wire [                            `BRM_Z0_W-1:0] load_zpv,
    input  wire                                             load_zpv_valid,
    input  wire [                           `BRM_CFG_W-1:0] cfg_bank0,
    input  wire [                           `BRM_CFG_W-1:0] cfg_bank1,
    input  wire                                             out_start,
    input  wire [                           `BRM_CTX_W-1:0] out_ctx,
    input  wire [                            `BRM_ID_W-1:0] out_id,
    input  wire [                         `BRM_FLAGS_W-1:0] out_flags,
    output wire [                          `BRM_DATA_W-1:0] m_axis_tdata,
    output wire                                             m_axis_tvalid,
    output wire                                             m_axis_tlast,
    output wire [                         `BRM_TUSER_W-1:0] m_axis_tuser
);

  generate
    if (SECTOR == 0) begin : g_gate
      gate_brm_region_pipe u_pipe (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_bank_trk    (s_bank_trk),
          .s_bank_clu    (s_bank_clu),
          .s_bank_mu     (s_bank_mu),
          .s_bank_trk_cnt(s_bank_trk_cnt),
          .s_bank_clu_cnt(s_bank_clu_cnt),
          .s_bank_mu_cnt (s_bank_mu_cnt),
          .load_start    (load_start),
          .load_slot     (load_slot),
          .load_ctx      (load_ctx),
          .load_epoch    (load_epoch),
          .load_zpv      (load_zpv),
          .load_zpv_valid(load_zpv_valid),
          .cfg_bank0     (cfg_bank0),
          .cfg_bank1     (cfg_bank1),
          .out_start     (out_start),
          .out_ctx       (out_ctx),
          .out_id        (out_id),
          .out_flags     (out_flags),
          .m_axis_tdata  (m_axis_tdata),
          .m_axis_tvalid (m_axis_tvalid),
          .m_axis_tlast  (m_axis_tlast),
          .m_axis_tuser  (m_axis_tuser)
      );
    end else begin : g_rtl
      brm_region_pipe_rtl #(
          .SECTOR(SECTOR)
      ) u_pipe (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_bank_trk    (s_bank_trk),
          .s_bank_clu    (s_bank_clu),
          .s_bank_mu     (s_bank_mu),
          .s_bank_trk_cnt(s_bank_trk_cnt),
          .s_bank_clu_cnt(s_bank_clu_cnt),
          .s_bank_mu_cnt (s_bank_mu_cnt),
          .load_start    (load_start),
          .load_slot     (load_slot),
          .load_ctx      (load_ctx),
          .load_epoch    (load_epoch),
          .load_zpv      (load_zpv),
          .load_zpv_valid(load_zpv_valid),
          .cfg_bank0     (cfg_bank0),
          .cfg_bank1     (cfg_bank1),
          .out_start     (out_start),
          .out_ctx       (out_ctx),
          .out_id        (out_id),
          .out_flags     (out_flags),
          .m_axis_tdata  (m_axis_tdata),
          .m_axis_tvalid (m_axis_tvalid),
          .m_axis_tlast  (m_axis_tlast),
          .m_axis_tuser  (m_axis_tuser)
      );
    end
  endgenerate

endmodule
`default_nettype wire
