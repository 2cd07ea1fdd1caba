`include "brm_defs.vh"

// Region pipeline for the three regions of one phi sector. The front end
// (load, linker and particle-flow builder) hands each region's candidates to
// the weight stage, and the sorter and packer follow on the fixed schedule.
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

  localparam TOK_W = 1 + `BRM_CTX_W + 2;
  localparam N_CAND = `BRM_N_CAND;
  localparam N_OUT = `BRM_N_OUT_CAND;

  // Load, linker and builder
  wire                          weight_start;
  wire [             TOK_W-1:0] weight_tok;
  wire [N_CAND*`BRM_CAND_W-1:0] weight_cand;

  brm_pf_front #(
      .SECTOR(SECTOR)
  ) u_front (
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
      .m_start       (weight_start),
      .m_tok         (weight_tok),
      .m_cand        (weight_cand)
  );

  // Pile-up weights
  wire                           sort_start;
  wire [              TOK_W-1:0] sort_tok;
  wire [N_CAND*`BRM_WCAND_W-1:0] sort_wcand;

  brm_pu_weight u_weight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_start (weight_start),
      .in_tok   (weight_tok),
      .s_cand   (weight_cand),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .out_start(sort_start),
      .out_tok  (sort_tok),
      .m_wcand  (sort_wcand)
  );

  // Top-16 sorter
  wire                          pack_start;
  wire [             TOK_W-1:0] pack_tok;
  wire [N_OUT*`BRM_WCAND_W-1:0] pack_rank;
  wire [             N_OUT-1:0] pack_rank_valid;

  brm_sorter u_sorter (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_start    (sort_start),
      .in_tok      (sort_tok),
      .s_wcand     (sort_wcand),
      .out_start   (pack_start),
      .out_tok     (pack_tok),
      .m_rank      (pack_rank),
      .m_rank_valid(pack_rank_valid)
  );

  // Output ring and stream
  brm_packer u_packer (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_start     (pack_start),
      .in_tok       (pack_tok),
      .s_rank       (pack_rank),
      .s_rank_valid (pack_rank_valid),
      .out_start    (out_start),
      .out_ctx      (out_ctx),
      .out_id       (out_id),
      .out_flags    (out_flags),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser)
  );

endmodule
