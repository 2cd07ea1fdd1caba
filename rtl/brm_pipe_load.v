`include "brm_defs.vh"

// Load stage of a region pipeline. We sample the head bank of the slot named
// at the load start, mark entries below each count valid, and put the
// region-local phi into the key field, which is not needed past the
// regionizer. Global phi is folded into -720 to 719 on the way. In the two
// middle cycles every track is tagged primary when its dz to the event's
// vertex passes the cut of its eta bin.
module brm_pipe_load #(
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
    input  wire                                  in_start,
    input  wire [                           1:0] in_slot,
    input  wire [                `BRM_CTX_W-1:0] in_ctx,
    input  wire                                  in_epoch,
    input  wire [                 `BRM_Z0_W-1:0] in_zpv,
    input  wire                                  in_zpv_valid,
    input  wire [     `BRM_N_DZ*`BRM_DZ_W-1:0] cfg_cut0,
    input  wire [     `BRM_N_DZ*`BRM_DZ_W-1:0] cfg_cut1,
    output wire                                  out_start,
    output wire [                           5:0] out_tok,
    output wire [  `BRM_CAP_TRK*`BRM_ROBJ_W-1:0] m_trk,
    output wire [  `BRM_CAP_CLU*`BRM_ROBJ_W-1:0] m_clu,
    output wire [   `BRM_CAP_MU*`BRM_ROBJ_W-1:0] m_mu,
    output wire [              `BRM_CAP_TRK-1:0] m_trk_valid,
    output wire [              `BRM_CAP_CLU-1:0] m_clu_valid,
    output wire [               `BRM_CAP_MU-1:0] m_mu_valid,
    output wire [              `BRM_CAP_TRK-1:0] m_trk_primary
);

  localparam N_TRK = `BRM_CAP_TRK;
  localparam N_CLU = `BRM_CAP_CLU;
  localparam N_MU = `BRM_CAP_MU;
  localparam OBJ_W = `BRM_ROBJ_W;
  localparam PHI_W = `BRM_PHI_W;
  localparam LPHI_W = `BRM_LPHI_W;
  localparam TRK_BANK_W = N_TRK * OBJ_W;
  localparam CLU_BANK_W = N_CLU * OBJ_W;
  localparam MU_BANK_W = N_MU * OBJ_W;
  localparam TRK_CNT_W = 5;
  localparam CLU_CNT_W = 5;
  localparam MU_CNT_W = 3;
  localparam TOK_W = 6;
  localparam LATENCY = `BRM_L_LOAD;
  localparam ETA_W = `BRM_ETA_W;
  localparam Z0_W = `BRM_Z0_W;
  localparam DZ_W = `BRM_DZ_W;
  localparam N_DZ = `BRM_N_DZ;
  localparam BIN_W = 2;

  // Eta bin edges of the vertex cuts, on abs(eta)
  localparam [ETA_W-1:0] BIN_EDGE1 = `BRM_DZ_BIN_STEP;
  localparam [ETA_W-1:0] BIN_EDGE2 = 2 * `BRM_DZ_BIN_STEP;
  localparam [ETA_W-1:0] BIN_EDGE3 = 3 * `BRM_DZ_BIN_STEP;

  // Two's complement, wide enough for phi minus the region offset
  localparam ARITH_W = 13;
  localparam integer REGION_OFFSET_INT = `BRM_SECTOR_W * SECTOR - (`BRM_PHI_HALF - `BRM_SECTOR_W / 2);
  localparam integer PERIOD_INT = `BRM_PHI_PERIOD;
  localparam integer HALF_INT = `BRM_PHI_HALF;
  localparam integer NEG_HALF_INT = (1 << ARITH_W) - `BRM_PHI_HALF;
  localparam [ARITH_W-1:0] REGION_OFFSET = REGION_OFFSET_INT[ARITH_W-1:0];
  localparam [ARITH_W-1:0] PERIOD = PERIOD_INT[ARITH_W-1:0];
  localparam [ARITH_W-1:0] HALF = HALF_INT[ARITH_W-1:0];
  localparam [ARITH_W-1:0] NEG_HALF = NEG_HALF_INT[ARITH_W-1:0];

  // Fold into -720 to 719, one period is enough for an 11-bit phi
  function automatic [ARITH_W-1:0] fold_phi;
    input [ARITH_W-1:0] value;
    begin
      if (!value[ARITH_W-1] && value >= HALF) fold_phi = value - PERIOD;
      else if (value[ARITH_W-1] && value < NEG_HALF) fold_phi = value + PERIOD;
      else fold_phi = value;
    end
  endfunction

  // Bank capture
  reg [TRK_BANK_W-1:0] trk_bank_reg;
  reg [CLU_BANK_W-1:0] clu_bank_reg;
  reg [ MU_BANK_W-1:0] mu_bank_reg;
  reg [ TRK_CNT_W-1:0] trk_cnt_reg;
  reg [ CLU_CNT_W-1:0] clu_cnt_reg;
  reg [  MU_CNT_W-1:0] mu_cnt_reg;
  reg [     TOK_W-1:0] tok_reg;
  reg [      Z0_W-1:0] zpv_reg;
  reg                  zpv_valid_reg;

  always @(posedge clk) begin
    if (in_start) begin
      zpv_reg       <= in_zpv;
      zpv_valid_reg <= in_zpv_valid;
    end
  end

  always @(posedge clk) begin
    if (in_start) begin
      case (in_slot)
        2'd0: begin
          trk_bank_reg <= s_bank_trk[0*TRK_BANK_W+:TRK_BANK_W];
          clu_bank_reg <= s_bank_clu[0*CLU_BANK_W+:CLU_BANK_W];
          mu_bank_reg  <= s_bank_mu[0*MU_BANK_W+:MU_BANK_W];
          trk_cnt_reg  <= s_bank_trk_cnt[0*TRK_CNT_W+:TRK_CNT_W];
          clu_cnt_reg  <= s_bank_clu_cnt[0*CLU_CNT_W+:CLU_CNT_W];
          mu_cnt_reg   <= s_bank_mu_cnt[0*MU_CNT_W+:MU_CNT_W];
        end
        2'd1: begin
          trk_bank_reg <= s_bank_trk[1*TRK_BANK_W+:TRK_BANK_W];
          clu_bank_reg <= s_bank_clu[1*CLU_BANK_W+:CLU_BANK_W];
          mu_bank_reg  <= s_bank_mu[1*MU_BANK_W+:MU_BANK_W];
          trk_cnt_reg  <= s_bank_trk_cnt[1*TRK_CNT_W+:TRK_CNT_W];
          clu_cnt_reg  <= s_bank_clu_cnt[1*CLU_CNT_W+:CLU_CNT_W];
          mu_cnt_reg   <= s_bank_mu_cnt[1*MU_CNT_W+:MU_CNT_W];
        end
        2'd2: begin
          trk_bank_reg <= s_bank_trk[2*TRK_BANK_W+:TRK_BANK_W];
          clu_bank_reg <= s_bank_clu[2*CLU_BANK_W+:CLU_BANK_W];
          mu_bank_reg  <= s_bank_mu[2*MU_BANK_W+:MU_BANK_W];
          trk_cnt_reg  <= s_bank_trk_cnt[2*TRK_CNT_W+:TRK_CNT_W];
          clu_cnt_reg  <= s_bank_clu_cnt[2*CLU_CNT_W+:CLU_CNT_W];
          mu_cnt_reg   <= s_bank_mu_cnt[2*MU_CNT_W+:MU_CNT_W];
        end
        default: begin
          trk_bank_reg <= {TRK_BANK_W{1'b0}};
          clu_bank_reg <= {CLU_BANK_W{1'b0}};
          mu_bank_reg  <= {MU_BANK_W{1'b0}};
          trk_cnt_reg  <= {TRK_CNT_W{1'b0}};
          clu_cnt_reg  <= {CLU_CNT_W{1'b0}};
          mu_cnt_reg   <= {MU_CNT_W{1'b0}};
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_reg <= {TOK_W{1'b0}};
    end else if (in_start) begin
      tok_reg <= {in_epoch, in_ctx, in_slot};
    end
  end

  // Start delay line
  reg [LATENCY-1:0] start_dly_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_dly_reg <= {LATENCY{1'b0}};
    end else begin
      start_dly_reg <= {start_dly_reg[LATENCY-2:0], in_start};
    end
  end

  // Output register is written in the last load cycle. The two cycles between
  // capture and output are kept free for vertex association.
  wire                  out_load = start_dly_reg[LATENCY-2];

  wire [TRK_BANK_W-1:0] trk_next;
  wire [CLU_BANK_W-1:0] clu_next;
  wire [ MU_BANK_W-1:0] mu_next;
  wire [     N_TRK-1:0] trk_valid_next;
  wire [     N_CLU-1:0] clu_valid_next;
  wire [      N_MU-1:0] mu_valid_next;

  genvar i;
  generate
    for (i = 0; i < N_TRK + N_CLU + N_MU; i = i + 1) begin : g_obj
      localparam IS_TRK = (i < N_TRK);
      localparam IS_CLU = (i >= N_TRK) && (i < N_TRK + N_CLU);
      localparam integer INDEX = IS_TRK ? i : (IS_CLU ? i - N_TRK : i - N_TRK - N_CLU);

      wire [OBJ_W-1:0] raw;
      wire valid;
      if (IS_TRK) begin : g_trk
        assign raw = trk_bank_reg[INDEX*OBJ_W+:OBJ_W];
        localparam [TRK_CNT_W-1:0] ENTRY = INDEX[TRK_CNT_W-1:0];
        assign valid = ENTRY < trk_cnt_reg;
      end else if (IS_CLU) begin : g_clu
        assign raw = clu_bank_reg[INDEX*OBJ_W+:OBJ_W];
        localparam [CLU_CNT_W-1:0] ENTRY = INDEX[CLU_CNT_W-1:0];
        assign valid = ENTRY < clu_cnt_reg;
      end else begin : g_mu
        assign raw = mu_bank_reg[INDEX*OBJ_W+:OBJ_W];
        localparam [MU_CNT_W-1:0] ENTRY = INDEX[MU_CNT_W-1:0];
        assign valid = ENTRY < mu_cnt_reg;
      end

      wire [  PHI_W-1:0] phi_raw = raw[`BRM_OBJ_PHI];
      wire [ARITH_W-1:0] phi = {{(ARITH_W - PHI_W) {phi_raw[PHI_W-1]}}, phi_raw};
      // Folded phi fits 11 bits, and lphi fits 10 bits for every held object
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ARITH_W-1:0] phi_fold = fold_phi(phi);
      wire [ARITH_W-1:0] lphi_fold = fold_phi(phi - REGION_OFFSET);
      /* verilator lint_on UNUSEDSIGNAL */
      wire [  PHI_W-1:0] phi_out = phi_fold[PHI_W-1:0];
      wire [ LPHI_W-1:0] lphi_out = lphi_fold[LPHI_W-1:0];

      reg  [  OBJ_W-1:0] obj;
      always @(*) begin
        obj = raw;
        obj[`BRM_OBJ_PHI] = phi_out;
        obj[`BRM_ROBJ_KEY] = lphi_out;
      end

      if (IS_TRK) begin : g_trk_out
        assign trk_next[INDEX*OBJ_W+:OBJ_W] = obj;
        assign trk_valid_next[INDEX] = valid;
      end else if (IS_CLU) begin : g_clu_out
        assign clu_next[INDEX*OBJ_W+:OBJ_W] = obj;
        assign clu_valid_next[INDEX] = valid;
      end else begin : g_mu_out
        assign mu_next[INDEX*OBJ_W+:OBJ_W] = obj;
        assign mu_valid_next[INDEX] = valid;
      end
    end
  endgenerate

  // Vertex association, bin and abs(dz) in the first middle cycle
  wire                   vtx_step = start_dly_reg[0];
  wire [  N_DZ*DZ_W-1:0] cut_next;
  reg  [  N_DZ*DZ_W-1:0] cut_reg;
  reg  [N_TRK*BIN_W-1:0] bin_reg;
  reg  [ N_TRK*Z0_W-1:0] dz_abs_reg;
  wire [      N_TRK-1:0] primary_next;

  assign cut_next = tok_reg[TOK_W-1] ? cfg_cut1 : cfg_cut0;

  always @(posedge clk) begin
    if (vtx_step) begin
      cut_reg <= cut_next;
    end
  end

  genvar t;
  generate
    for (t = 0; t < N_TRK; t = t + 1) begin : g_vtx
      /* verilator lint_off UNUSEDSIGNAL */
      // abs(dz) is at most 1023, so its top bit is always clear
      wire [OBJ_W-1:0] track = trk_bank_reg[t*OBJ_W+:OBJ_W];
      wire [   Z0_W:0] dz_abs;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ETA_W-1:0] eta = track[`BRM_OBJ_ETA];
      wire [ETA_W-1:0] eta_abs = eta[ETA_W-1] ? -eta : eta;
      wire [BIN_W-1:0] bin;
      wire [ Z0_W-1:0] z0 = track[`BRM_OBJ_Z0];
      wire [   Z0_W:0] dz = {z0[Z0_W-1], z0} - {zpv_reg[Z0_W-1], zpv_reg};
      reg  [ DZ_W-1:0] cut;

      assign dz_abs = dz[Z0_W] ? -dz : dz;
      assign bin = (eta_abs >= BIN_EDGE3) ? 2'd3 : (eta_abs >= BIN_EDGE2) ? 2'd2 :
          (eta_abs >= BIN_EDGE1) ? 2'd1 : 2'd0;

      always @(*) begin
        case (bin_reg[t*BIN_W+:BIN_W])
          2'd0:    cut = cut_reg[0*DZ_W+:DZ_W];
          2'd1:    cut = cut_reg[1*DZ_W+:DZ_W];
          2'd2:    cut = cut_reg[2*DZ_W+:DZ_W];
          default: cut = cut_reg[3*DZ_W+:DZ_W];
        endcase
      end

      always @(posedge clk) begin
        if (vtx_step) begin
          bin_reg[t*BIN_W+:BIN_W]  <= bin;
          dz_abs_reg[t*Z0_W+:Z0_W] <= dz_abs[Z0_W-1:0];
        end
      end

      // A vertex word with its valid bit clear tags every track primary
      assign primary_next[t] = !zpv_valid_reg || (dz_abs_reg[t*Z0_W+:Z0_W] <= cut);
    end
  endgenerate

  // Output register
  reg [TRK_BANK_W-1:0] trk_out_reg;
  reg [CLU_BANK_W-1:0] clu_out_reg;
  reg [ MU_BANK_W-1:0] mu_out_reg;
  reg [     N_TRK-1:0] trk_valid_out_reg;
  reg [     N_CLU-1:0] clu_valid_out_reg;
  reg [      N_MU-1:0] mu_valid_out_reg;
  reg [     TOK_W-1:0] tok_out_reg;
  reg [     N_TRK-1:0] trk_primary_out_reg;

  always @(posedge clk) begin
    if (out_load) begin
      trk_out_reg         <= trk_next;
      clu_out_reg         <= clu_next;
      mu_out_reg          <= mu_next;
      trk_primary_out_reg <= primary_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_valid_out_reg <= {N_TRK{1'b0}};
      clu_valid_out_reg <= {N_CLU{1'b0}};
      mu_valid_out_reg  <= {N_MU{1'b0}};
      tok_out_reg       <= {TOK_W{1'b0}};
    end else if (out_load) begin
      trk_valid_out_reg <= trk_valid_next;
      clu_valid_out_reg <= clu_valid_next;
      mu_valid_out_reg  <= mu_valid_next;
      tok_out_reg       <= tok_reg;
    end
  end

  assign out_start = start_dly_reg[LATENCY-1];
  assign out_tok = tok_out_reg;
  assign m_trk = trk_out_reg;
  assign m_clu = clu_out_reg;
  assign m_mu = mu_out_reg;
  assign m_trk_valid = trk_valid_out_reg;
  assign m_clu_valid = clu_valid_out_reg;
  assign m_mu_valid = mu_valid_out_reg;
  assign m_trk_primary = trk_primary_out_reg;

endmodule
