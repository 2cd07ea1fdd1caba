`include "brm_defs.vh"

// Front half of a region pipeline: load stage, linker and particle-flow
// builder. Each stage hands the next one a start strobe, its region token
// {epoch, ctx, slot} and an output register that holds for one slot period.
module brm_pf_front #(
    parameter SECTOR = 0
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [3*`BRM_CAP_TRK*`BRM_ROBJ_W-1:0] s_bank_trk,
    input  wire [3*`BRM_CAP_CLU*`BRM_ROBJ_W-1:0] s_bank_clu,
    input  wire [ 3*`BRM_CAP_MU*`BRM_ROBJ_W-1:0] s_bank_mu,
    input  wire [                       3*5-1:0] s_bank_trk_cnt,
    input  wire [                       3*5-1:0] s_bank_clu_cnt,
    input  wire [                       3*3-1:0] s_bank_mu_cnt,
    input  wire                                  load_start,
    input  wire [                           1:0] load_slot,
    input  wire [                `BRM_CTX_W-1:0] load_ctx,
    input  wire                                  load_epoch,
    input  wire [                 `BRM_Z0_W-1:0] load_zpv,
    input  wire                                  load_zpv_valid,
    input  wire [                `BRM_CFG_W-1:0] cfg_bank0,
    input  wire [                `BRM_CFG_W-1:0] cfg_bank1,
    output wire                                  m_start,
    output wire [                           5:0] m_tok,
    output wire [   `BRM_N_CAND*`BRM_CAND_W-1:0] m_cand
);

  localparam N_TRK = `BRM_CAP_TRK;
  localparam N_CLU = `BRM_CAP_CLU;
  localparam N_MU = `BRM_CAP_MU;
  localparam OBJ_W = `BRM_ROBJ_W;
  localparam TOK_W = 6;
  localparam CLU_INDEX_W = 4;

  // Load stage
  wire                   load_out_start;
  wire [      TOK_W-1:0] load_out_tok;
  wire [N_TRK*OBJ_W-1:0] load_trk;
  wire [N_CLU*OBJ_W-1:0] load_clu;
  wire [ N_MU*OBJ_W-1:0] load_mu;
  wire [      N_TRK-1:0] load_trk_valid;
  wire [      N_CLU-1:0] load_clu_valid;
  wire [       N_MU-1:0] load_mu_valid;
  wire [      N_TRK-1:0] load_trk_primary;

  brm_pipe_load #(
      .SECTOR(SECTOR)
  ) u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_bank_trk    (s_bank_trk),
      .s_bank_clu    (s_bank_clu),
      .s_bank_mu     (s_bank_mu),
      .s_bank_trk_cnt(s_bank_trk_cnt),
      .s_bank_clu_cnt(s_bank_clu_cnt),
      .s_bank_mu_cnt (s_bank_mu_cnt),
      .in_start      (load_start),
      .in_slot       (load_slot),
      .in_ctx        (load_ctx),
      .in_epoch      (load_epoch),
      .in_zpv        (load_zpv),
      .in_zpv_valid  (load_zpv_valid),
      .cfg_cut0      (cfg_bank0[`BRM_CFG_DZ_LSB+:`BRM_N_DZ*`BRM_DZ_W]),
      .cfg_cut1      (cfg_bank1[`BRM_CFG_DZ_LSB+:`BRM_N_DZ*`BRM_DZ_W]),
      .out_start     (load_out_start),
      .out_tok       (load_out_tok),
      .m_trk         (load_trk),
      .m_clu         (load_clu),
      .m_mu          (load_mu),
      .m_trk_valid   (load_trk_valid),
      .m_clu_valid   (load_clu_valid),
      .m_mu_valid    (load_mu_valid),
      .m_trk_primary (load_trk_primary)
  );

  // Linker
  wire                         link_out_start;
  wire [            TOK_W-1:0] link_out_tok;
  wire [      N_TRK*OBJ_W-1:0] link_trk;
  wire [      N_CLU*OBJ_W-1:0] link_clu;
  wire [            N_TRK-1:0] link_trk_valid;
  wire [            N_CLU-1:0] link_clu_valid;
  wire [            N_TRK-1:0] link_trk_primary;
  wire [            N_TRK-1:0] link_trk_mu_linked;
  wire [            N_TRK-1:0] link_trk_clu_linked;
  wire [N_TRK*CLU_INDEX_W-1:0] link_trk_clu_index;

  brm_linker u_linker (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_start        (load_out_start),
      .in_tok          (load_out_tok),
      .s_trk           (load_trk),
      .s_clu           (load_clu),
      .s_mu            (load_mu),
      .s_trk_valid     (load_trk_valid),
      .s_clu_valid     (load_clu_valid),
      .s_mu_valid      (load_mu_valid),
      .s_trk_primary   (load_trk_primary),
      .cfg_bank0       (cfg_bank0),
      .cfg_bank1       (cfg_bank1),
      .out_start       (link_out_start),
      .out_tok         (link_out_tok),
      .m_trk           (link_trk),
      .m_clu           (link_clu),
      .m_trk_valid     (link_trk_valid),
      .m_clu_valid     (link_clu_valid),
      .m_trk_primary   (link_trk_primary),
      .m_trk_mu_linked (link_trk_mu_linked),
      .m_trk_clu_linked(link_trk_clu_linked),
      .m_trk_clu_index (link_trk_clu_index)
  );

  // Particle-flow builder
  brm_pf_builder u_builder (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_start        (link_out_start),
      .in_tok          (link_out_tok),
      .s_trk           (link_trk),
      .s_clu           (link_clu),
      .s_trk_valid     (link_trk_valid),
      .s_clu_valid     (link_clu_valid),
      .s_trk_primary   (link_trk_primary),
      .s_trk_mu_linked (link_trk_mu_linked),
      .s_trk_clu_linked(link_trk_clu_linked),
      .s_trk_clu_index (link_trk_clu_index),
      .cfg_bank0       (cfg_bank0),
      .cfg_bank1       (cfg_bank1),
      .out_start       (m_start),
      .out_tok         (m_tok),
      .m_cand          (m_cand)
  );

endmodule
