`include "brm_defs.vh"

// Particle-flow builder. We sum the pT of the tracks linked to each cluster,
// two tracks a cycle, while a separate pipeline fetches each track's linked
// cluster and runs the E/p window. Once the sums are in, every cluster gets
// its residual and the threshold of its bin, and the candidates (40 at the
// default size) are written in the last cycle of the input window. Fewer
// tracks or clusters than the defaults are for layout at reduced size only.
module brm_pf_builder #(
    parameter N_TRK = `BRM_CAP_TRK,
    parameter N_CLU = `BRM_CAP_CLU
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 in_start,
    input  wire [                          5:0] in_tok,
    input  wire [        N_TRK*`BRM_ROBJ_W-1:0] s_trk,
    input  wire [        N_CLU*`BRM_ROBJ_W-1:0] s_clu,
    input  wire [                    N_TRK-1:0] s_trk_valid,
    input  wire [                    N_CLU-1:0] s_clu_valid,
    input  wire [                    N_TRK-1:0] s_trk_primary,
    input  wire [                    N_TRK-1:0] s_trk_mu_linked,
    input  wire [                    N_TRK-1:0] s_trk_clu_linked,
    input  wire [                  N_TRK*4-1:0] s_trk_clu_index,
    input  wire [               `BRM_CFG_W-1:0] cfg_bank0,
    input  wire [               `BRM_CFG_W-1:0] cfg_bank1,
    output wire                                 out_start,
    output wire [                          5:0] out_tok,
    output wire [(N_TRK+N_CLU)*`BRM_CAND_W-1:0] m_cand
);

  localparam N_CAND = N_TRK + N_CLU;
  localparam OBJ_W = `BRM_ROBJ_W;
  localparam CAND_W = `BRM_CAND_W;
  localparam CFG_W = `BRM_CFG_W;
  localparam PT_W = `BRM_PT_W;
  localparam N_RES = `BRM_N_RES;
  localparam RES_LSB = `BRM_CFG_RES_LSB;
  localparam EP_W = 8;
  localparam EP_FRAC = 4;
  localparam TOK_W = 6;
  localparam TOK_EPOCH = 5;
  localparam LATENCY = `BRM_L_PF;

  localparam CLU_INDEX_W = 4;
  localparam N_PAIRS = N_TRK / 2;
  localparam STEP_W = 4;
  localparam integer LAST_STEP_INT = N_PAIRS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INT[STEP_W-1:0];
  // Sum of 24 track pT values
  localparam SUM_W = PT_W + 5;
  localparam RESID_W = SUM_W + 1;
  localparam BIN_W = 4;
  localparam BIN_SHIFT = 4;
  localparam PROD_W = EP_W + PT_W;
  localparam SCALED_W = PT_W + EP_FRAC;

  // Configuration of this region's epoch
  // The cone fields are used by the linker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] cfg = in_tok[TOK_EPOCH] ? cfg_bank1 : cfg_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EP_W-1:0] ep_min = cfg[`BRM_CFG_EP_MIN];
  wire [EP_W-1:0] ep_max = cfg[`BRM_CFG_EP_MAX];

  wire [PT_W-1:0] res_thr[0:N_RES-1];

  // Fields used by the sums and the E/p test
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PT_W-1:0] trk_pt[0:N_TRK-1];
  wire [CLU_INDEX_W-1:0] trk_clu_index[0:N_TRK-1];
  wire [PT_W-1:0] clu_pt[0:N_CLU-1];
  wire clu_em[0:N_CLU-1];

  genvar i;
  generate
    for (i = 0; i < N_TRK; i = i + 1) begin : g_trk_field
      wire [OBJ_W-1:0] obj = s_trk[i*OBJ_W+:OBJ_W];
      assign trk_pt[i] = obj[`BRM_OBJ_PT];
      assign trk_clu_index[i] = s_trk_clu_index[i*CLU_INDEX_W+:CLU_INDEX_W];
    end
    for (i = 0; i < N_CLU; i = i + 1) begin : g_clu_field
      wire [OBJ_W-1:0] obj = s_clu[i*OBJ_W+:OBJ_W];
      assign clu_pt[i] = obj[`BRM_OBJ_PT];
      assign clu_em[i] = obj[`BRM_OBJ_EM];
    end
    /* verilator lint_on UNUSEDSIGNAL */
    for (i = 0; i < N_RES; i = i + 1) begin : g_res_thr
      assign res_thr[i] = cfg[RES_LSB+PT_W*i+:PT_W];
    end
  endgenerate

  // Start delay line
  reg [LATENCY-1:0] start_dly_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_dly_reg <= {LATENCY{1'b0}};
    end else begin
      start_dly_reg <= {start_dly_reg[LATENCY-2:0], in_start};
    end
  end

  // Track fetch for the sums, two tracks a cycle from the start cycle on
  reg              fetch_busy_reg;
  reg [STEP_W-1:0] fetch_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_busy_reg <= 1'b0;
      fetch_step_reg <= {STEP_W{1'b0}};
    end else if (in_start) begin
      fetch_busy_reg <= 1'b1;
      fetch_step_reg <= {{(STEP_W - 1) {1'b0}}, 1'b1};
    end else if (fetch_busy_reg) begin
      fetch_busy_reg <= fetch_step_reg != LAST_STEP;
      fetch_step_reg <= fetch_step_reg + 1'b1;
    end
  end

  wire [STEP_W-1:0] fetch_step = in_start ? {STEP_W{1'b0}} : fetch_step_reg;
  wire [STEP_W:0] trk_even = {fetch_step, 1'b0};
  wire [STEP_W:0] trk_odd = {fetch_step, 1'b1};

  reg fetch_active_reg;
  reg fetch_first_reg;
  reg [PT_W-1:0] even_pt_reg;
  reg even_linked_reg;
  reg [CLU_INDEX_W-1:0] even_index_reg;
  reg [PT_W-1:0] odd_pt_reg;
  reg odd_linked_reg;
  reg [CLU_INDEX_W-1:0] odd_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_active_reg <= 1'b0;
    end else begin
      fetch_active_reg <= in_start | fetch_busy_reg;
    end
  end

  always @(posedge clk) begin
    fetch_first_reg <= in_start;
    even_pt_reg     <= trk_pt[trk_even];
    even_linked_reg <= s_trk_clu_linked[trk_even];
    even_index_reg  <= trk_clu_index[trk_even];
    odd_pt_reg      <= trk_pt[trk_odd];
    odd_linked_reg  <= s_trk_clu_linked[trk_odd];
    odd_index_reg   <= trk_clu_index[trk_odd];
  end

  // Sums and residuals per cluster. The residual and threshold registers run
  // free and settle one cycle after the sums, which are complete from the 14th
  // cycle of the window.
  reg [SUM_W-1:0] sum_reg[0:N_CLU-1];
  reg has_link_reg[0:N_CLU-1];
  reg [RESID_W-1:0] resid_reg[0:N_CLU-1];
  reg [PT_W-1:0] thr_reg[0:N_CLU-1];

  generate
    for (i = 0; i < N_CLU; i = i + 1) begin : g_sum
      localparam [CLU_INDEX_W-1:0] CLU = i;

      wire even_hit = even_linked_reg && even_index_reg == CLU;
      wire odd_hit = odd_linked_reg && odd_index_reg == CLU;
      wire [SUM_W-1:0] even_term = even_hit ? {{(SUM_W - PT_W) {1'b0}}, even_pt_reg} : {SUM_W{1'b0}};
      wire [SUM_W-1:0] odd_term = odd_hit ? {{(SUM_W - PT_W) {1'b0}}, odd_pt_reg} : {SUM_W{1'b0}};
      wire [SUM_W-1:0] base = fetch_first_reg ? {SUM_W{1'b0}} : sum_reg[i];

      always @(posedge clk) begin
        if (fetch_active_reg) begin
          sum_reg[i]      <= base + even_term + odd_term;
          has_link_reg[i] <= (has_link_reg[i] && !fetch_first_reg) || even_hit || odd_hit;
        end
      end

      // Bin min(15, sum >> 4)
      wire [SUM_W-1:0] sum = sum_reg[i];
      wire bin_saturate = |sum[SUM_W-1:BIN_SHIFT+BIN_W];
      wire [BIN_W-1:0] bin = bin_saturate ? {BIN_W{1'b1}} : sum[BIN_SHIFT+:BIN_W];

      always @(posedge clk) begin
        resid_reg[i] <= {{(RESID_W - PT_W) {1'b0}}, clu_pt[i]} - {1'b0, sum};
        thr_reg[i]   <= res_thr[bin];
      end
    end
  endgenerate

  // Electron test per track, free running on the input register
  reg [PT_W-1:0] link_pt_reg[0:N_TRK-1];
  reg link_em_reg[0:N_TRK-1];
  reg [PROD_W-1:0] min_prod_reg[0:N_TRK-1];
  reg [PROD_W-1:0] max_prod_reg[0:N_TRK-1];
  reg [SCALED_W-1:0] scaled_reg[0:N_TRK-1];
  reg scaled_em_reg[0:N_TRK-1];
  reg electron_reg[0:N_TRK-1];

  generate
    for (i = 0; i < N_TRK; i = i + 1) begin : g_electron
      always @(posedge clk) begin
        link_pt_reg[i] <= clu_pt[trk_clu_index[i]];
        link_em_reg[i] <= clu_em[trk_clu_index[i]];
        min_prod_reg[i] <= {{PT_W{1'b0}}, ep_min} * {{EP_W{1'b0}}, trk_pt[i]};
        max_prod_reg[i] <= {{PT_W{1'b0}}, ep_max} * {{EP_W{1'b0}}, trk_pt[i]};
        scaled_reg[i] <= {link_pt_reg[i], {EP_FRAC{1'b0}}};
        scaled_em_reg[i] <= link_em_reg[i];
        electron_reg[i]  <= scaled_em_reg[i] &&
            min_prod_reg[i] <= {{(PROD_W - SCALED_W) {1'b0}}, scaled_reg[i]} &&
            {{(PROD_W - SCALED_W) {1'b0}}, scaled_reg[i]} <= max_prod_reg[i];
      end
    end
  endgenerate

  // Candidates
  wire [N_CAND*CAND_W-1:0] cand_next;

  generate
    for (i = 0; i < N_TRK; i = i + 1) begin : g_trk_cand
      wire [ OBJ_W-1:0] obj = s_trk[i*OBJ_W+:OBJ_W];
      reg  [CAND_W-1:0] cand;

      always @(*) begin
        cand = {CAND_W{1'b0}};
        if (s_trk_valid[i]) begin
          cand[`BRM_CAND_VALID] = 1'b1;
          if (s_trk_mu_linked[i]) cand[`BRM_CAND_TYPE] = `BRM_TYPE_MUON;
          else if (s_trk_clu_linked[i] && electron_reg[i])
            cand[`BRM_CAND_TYPE] = `BRM_TYPE_ELECTRON;
          else cand[`BRM_CAND_TYPE] = `BRM_TYPE_CHARGED;
          cand[`BRM_CAND_PT]      = obj[`BRM_OBJ_PT];
          cand[`BRM_CAND_ETA]     = obj[`BRM_OBJ_ETA];
          cand[`BRM_CAND_PHI]     = obj[`BRM_OBJ_PHI];
          cand[`BRM_CAND_LPHI]    = obj[`BRM_ROBJ_KEY];
          cand[`BRM_CAND_CHARGE]  = obj[`BRM_OBJ_CHARGE];
          cand[`BRM_CAND_Z0]      = obj[`BRM_OBJ_Z0];
          cand[`BRM_CAND_CORE]    = obj[`BRM_ROBJ_CORE];
          cand[`BRM_CAND_PRIMARY] = s_trk_primary[i];
        end
      end

      assign cand_next[i*CAND_W+:CAND_W] = cand;
    end

    for (i = 0; i < N_CLU; i = i + 1) begin : g_clu_cand
      // Charge and z0 bits of a cluster word are not carried
      /* verilator lint_off UNUSEDSIGNAL */
      wire [OBJ_W-1:0] obj = s_clu[i*OBJ_W+:OBJ_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [RESID_W-1:0] resid = resid_reg[i];
      wire above = !resid[RESID_W-1] && resid[RESID_W-2:0] > {{(RESID_W - 1 - PT_W) {1'b0}}, thr_reg[i]};
      reg [CAND_W-1:0] cand;

      always @(*) begin
        cand = {CAND_W{1'b0}};
        if (s_clu_valid[i] && (!has_link_reg[i] || above)) begin
          cand[`BRM_CAND_VALID] = 1'b1;
          cand[`BRM_CAND_TYPE]  = obj[`BRM_OBJ_EM] ? `BRM_TYPE_PHOTON : `BRM_TYPE_NEUTRAL;
          cand[`BRM_CAND_PT]    = has_link_reg[i] ? resid[PT_W-1:0] : obj[`BRM_OBJ_PT];
          cand[`BRM_CAND_ETA]   = obj[`BRM_OBJ_ETA];
          cand[`BRM_CAND_PHI]   = obj[`BRM_OBJ_PHI];
          cand[`BRM_CAND_LPHI]  = obj[`BRM_ROBJ_KEY];
          cand[`BRM_CAND_CORE]  = obj[`BRM_ROBJ_CORE];
        end
      end

      assign cand_next[(N_TRK+i)*CAND_W+:CAND_W] = cand;
    end
  endgenerate

  // Output register, written in the last cycle of the input window
  wire out_load = start_dly_reg[LATENCY-2];

  reg [N_CAND*CAND_W-1:0] cand_out_reg;
  reg [TOK_W-1:0] tok_out_reg;

  always @(posedge clk) begin
    if (out_load) begin
      cand_out_reg <= cand_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_out_reg <= {TOK_W{1'b0}};
    end else if (out_load) begin
      tok_out_reg <= in_tok;
    end
  end

  assign out_start = start_dly_reg[LATENCY-1];
  assign out_tok = tok_out_reg;
  assign m_cand = cand_out_reg;

endmodule
