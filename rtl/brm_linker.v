`include "brm_defs.vh"

// Track-cluster and muon-track linker. Thirty-two distance lanes take one
// muon against the 24 tracks per cycle for four cycles, then two tracks
// against the 16 clusters per cycle for twelve cycles. Each half of the lanes
// feeds a pipelined minimum tree, and only the winner is checked against the
// cone, at the tree output, because the nearest pair is inside if any pair is.
// Results collect in per-track registers and move to the output register
// together with a copy of the objects, after the muon-linked mask is applied.
module brm_linker (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                in_start,
    input  wire [                         5:0] in_tok,
    input  wire [`BRM_CAP_TRK*`BRM_ROBJ_W-1:0] s_trk,
    input  wire [`BRM_CAP_CLU*`BRM_ROBJ_W-1:0] s_clu,
    input  wire [ `BRM_CAP_MU*`BRM_ROBJ_W-1:0] s_mu,
    input  wire [            `BRM_CAP_TRK-1:0] s_trk_valid,
    input  wire [            `BRM_CAP_CLU-1:0] s_clu_valid,
    input  wire [             `BRM_CAP_MU-1:0] s_mu_valid,
    input  wire [            `BRM_CAP_TRK-1:0] s_trk_primary,
    // Only the cone fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              `BRM_CFG_W-1:0] cfg_bank0,
    input  wire [              `BRM_CFG_W-1:0] cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                out_start,
    output wire [                         5:0] out_tok,
    output wire [`BRM_CAP_TRK*`BRM_ROBJ_W-1:0] m_trk,
    output wire [`BRM_CAP_CLU*`BRM_ROBJ_W-1:0] m_clu,
    output wire [            `BRM_CAP_TRK-1:0] m_trk_valid,
    output wire [            `BRM_CAP_CLU-1:0] m_clu_valid,
    output wire [            `BRM_CAP_TRK-1:0] m_trk_primary,
    output wire [            `BRM_CAP_TRK-1:0] m_trk_mu_linked,
    output wire [            `BRM_CAP_TRK-1:0] m_trk_clu_linked,
    output wire [          `BRM_CAP_TRK*4-1:0] m_trk_clu_index
);

  localparam N_TRK = `BRM_CAP_TRK;
  localparam N_CLU = `BRM_CAP_CLU;
  localparam N_MU = `BRM_CAP_MU;
  localparam OBJ_W = `BRM_ROBJ_W;
  localparam ETA_W = `BRM_ETA_W;
  localparam LPHI_W = `BRM_LPHI_W;
  localparam DIST2_W = `BRM_DIST2_W;
  localparam CONE_W = `BRM_CONE_W;
  localparam KEY_W = DIST2_W + 1;
  localparam TOK_W = 6;
  localparam TOK_EPOCH = 5;
  localparam LATENCY = `BRM_L_LINK;
  localparam WINDOW = `BRM_SLOT_PERIOD;

  localparam N_LANES = 32;
  localparam HALF_LANES = N_LANES / 2;
  localparam TREE_LEVELS = 4;
  localparam LANE_DEPTH = 3;
  localparam TAG_DEPTH = LANE_DEPTH + TREE_LEVELS;
  localparam N_PAIRS = N_TRK / 2;
  localparam N_STEPS = N_MU + N_PAIRS;
  localparam STEP_W = 4;
  localparam MU_INDEX_W = 2;
  localparam TRK_INDEX_W = 5;
  localparam CLU_INDEX_W = 4;
  localparam [STEP_W-1:0] MU_STEPS = N_MU;
  localparam integer LAST_STEP_INT = N_STEPS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_INT[STEP_W-1:0];

  // Positions as arrays, the lanes need nothing else
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ ETA_W-1:0] trk_eta [0:N_TRK-1];
  wire [LPHI_W-1:0] trk_lphi[0:N_TRK-1];
  wire [ ETA_W-1:0] clu_eta [0:N_CLU-1];
  wire [LPHI_W-1:0] clu_lphi[0:N_CLU-1];
  wire [ ETA_W-1:0] mu_eta  [ 0:N_MU-1];
  wire [LPHI_W-1:0] mu_lphi [ 0:N_MU-1];

  genvar i;
  generate
    for (i = 0; i < N_TRK; i = i + 1) begin : g_trk_field
      wire [OBJ_W-1:0] obj = s_trk[i*OBJ_W+:OBJ_W];
      assign trk_eta[i]  = obj[`BRM_OBJ_ETA];
      assign trk_lphi[i] = obj[`BRM_ROBJ_KEY];
    end
    for (i = 0; i < N_CLU; i = i + 1) begin : g_clu_field
      wire [OBJ_W-1:0] obj = s_clu[i*OBJ_W+:OBJ_W];
      assign clu_eta[i]  = obj[`BRM_OBJ_ETA];
      assign clu_lphi[i] = obj[`BRM_ROBJ_KEY];
    end
    for (i = 0; i < N_MU; i = i + 1) begin : g_mu_field
      wire [OBJ_W-1:0] obj = s_mu[i*OBJ_W+:OBJ_W];
      assign mu_eta[i]  = obj[`BRM_OBJ_ETA];
      assign mu_lphi[i] = obj[`BRM_ROBJ_KEY];
    end
  endgenerate
  /* verilator lint_on UNUSEDSIGNAL */

  // Start delay line
  reg [LATENCY-1:0] start_dly_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_dly_reg <= {LATENCY{1'b0}};
    end else begin
      start_dly_reg <= {start_dly_reg[LATENCY-2:0], in_start};
    end
  end

  // Issue sequencer, the first step goes out in the start cycle
  reg              issue_busy_reg;
  reg [STEP_W-1:0] issue_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_busy_reg <= 1'b0;
      issue_step_reg <= {STEP_W{1'b0}};
    end else if (in_start) begin
      issue_busy_reg <= 1'b1;
      issue_step_reg <= {{(STEP_W - 1) {1'b0}}, 1'b1};
    end else if (issue_busy_reg) begin
      issue_busy_reg <= issue_step_reg != LAST_STEP;
      issue_step_reg <= issue_step_reg + 1'b1;
    end
  end

  wire issue_valid = in_start | issue_busy_reg;
  wire [STEP_W-1:0] issue_step = in_start ? {STEP_W{1'b0}} : issue_step_reg;
  wire issue_muon = issue_step < MU_STEPS;
  wire [STEP_W-1:0] issue_pair = issue_muon ? {STEP_W{1'b0}} : issue_step - MU_STEPS;
  wire [MU_INDEX_W-1:0] issue_mu = issue_step[MU_INDEX_W-1:0];
  wire [TRK_INDEX_W-1:0] trk_even = {issue_pair, 1'b0};
  wire [TRK_INDEX_W-1:0] trk_odd = {issue_pair, 1'b1};

  // Operand A, shared by each half of the lanes
  wire [ETA_W-1:0] lo_a_eta = issue_muon ? mu_eta[issue_mu] : trk_eta[trk_even];
  wire [LPHI_W-1:0] lo_a_lphi = issue_muon ? mu_lphi[issue_mu] : trk_lphi[trk_even];
  wire lo_a_valid = issue_muon ? s_mu_valid[issue_mu] : s_trk_valid[trk_even];
  wire [ETA_W-1:0] hi_a_eta = issue_muon ? mu_eta[issue_mu] : trk_eta[trk_odd];
  wire [LPHI_W-1:0] hi_a_lphi = issue_muon ? mu_lphi[issue_mu] : trk_lphi[trk_odd];
  wire hi_a_valid = issue_muon ? s_mu_valid[issue_mu] : s_trk_valid[trk_odd];

  // Lanes
  wire [HALF_LANES*KEY_W-1:0] lo_keys;
  wire [HALF_LANES*KEY_W-1:0] hi_keys;

  generate
    for (i = 0; i < N_LANES; i = i + 1) begin : g_lane
      localparam IS_HI = i >= HALF_LANES;
      localparam CLU = i % HALF_LANES;

      wire [ ETA_W-1:0] b_eta;
      wire [LPHI_W-1:0] b_lphi;
      wire              b_valid;
      wire [ KEY_W-1:0] key;

      if (i < N_TRK) begin : g_both
        assign b_eta   = issue_muon ? trk_eta[i] : clu_eta[CLU];
        assign b_lphi  = issue_muon ? trk_lphi[i] : clu_lphi[CLU];
        assign b_valid = issue_muon ? s_trk_valid[i] : s_clu_valid[CLU];
      end else begin : g_cluster
        assign b_eta   = clu_eta[CLU];
        assign b_lphi  = clu_lphi[CLU];
        assign b_valid = !issue_muon && s_clu_valid[CLU];
      end

      brm_link_lane u_lane (
          .clk    (clk),
          .a_eta  (IS_HI ? hi_a_eta : lo_a_eta),
          .a_lphi (IS_HI ? hi_a_lphi : lo_a_lphi),
          .a_valid(IS_HI ? hi_a_valid : lo_a_valid),
          .b_eta  (b_eta),
          .b_lphi (b_lphi),
          .b_valid(b_valid),
          .m_key  (key)
      );

      if (IS_HI) begin : g_hi
        assign hi_keys[CLU*KEY_W+:KEY_W] = key;
      end else begin : g_lo
        assign lo_keys[CLU*KEY_W+:KEY_W] = key;
      end
    end
  endgenerate

  // Minimum trees
  wire [      KEY_W-1:0] lo_min_key;
  wire [TREE_LEVELS-1:0] lo_min_index;
  wire [      KEY_W-1:0] hi_min_key;
  wire [TREE_LEVELS-1:0] hi_min_index;

  brm_min_tree #(
      .KEY_W (KEY_W),
      .LEVELS(TREE_LEVELS)
  ) u_lo_tree (
      .clk    (clk),
      .s_key  (lo_keys),
      .m_key  (lo_min_key),
      .m_index(lo_min_index)
  );

  brm_min_tree #(
      .KEY_W (KEY_W),
      .LEVELS(TREE_LEVELS)
  ) u_hi_tree (
      .clk    (clk),
      .s_key  (hi_keys),
      .m_key  (hi_min_key),
      .m_index(hi_min_index)
  );

  // Issue tag, follows the lanes and trees
  reg [       TAG_DEPTH-1:0] tag_active_reg;
  reg [       TAG_DEPTH-1:0] tag_muon_reg;
  reg [       TAG_DEPTH-1:0] tag_epoch_reg;
  reg [TAG_DEPTH*STEP_W-1:0] tag_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_active_reg <= {TAG_DEPTH{1'b0}};
    end else begin
      tag_active_reg <= {tag_active_reg[TAG_DEPTH-2:0], issue_valid};
    end
  end

  always @(posedge clk) begin
    tag_muon_reg <= {tag_muon_reg[TAG_DEPTH-2:0], issue_muon};
    tag_epoch_reg <= {tag_epoch_reg[TAG_DEPTH-2:0], in_tok[TOK_EPOCH]};
    tag_index_reg <= {
      tag_index_reg[(TAG_DEPTH-1)*STEP_W-1:0], issue_muon ? issue_step : issue_pair
    };
  end

  wire tree_active = tag_active_reg[TAG_DEPTH-1];
  wire tree_muon = tag_muon_reg[TAG_DEPTH-1];
  wire tree_epoch = tag_epoch_reg[TAG_DEPTH-1];
  wire [STEP_W-1:0] tree_index = tag_index_reg[TAG_DEPTH*STEP_W-1-:STEP_W];

  // Track-cluster results
  wire [CONE_W-1:0] link_cone = tree_epoch ? cfg_bank1[`BRM_CFG_LINK_CONE] : cfg_bank0[`BRM_CFG_LINK_CONE];
  wire [DIST2_W-1:0] link_cone_wide = {{(DIST2_W - CONE_W) {1'b0}}, link_cone};
  wire lo_inside = !lo_min_key[KEY_W-1] && lo_min_key[DIST2_W-1:0] <= link_cone_wide;
  wire hi_inside = !hi_min_key[KEY_W-1] && hi_min_key[DIST2_W-1:0] <= link_cone_wide;
  wire pair_write = tree_active && !tree_muon;

  reg [N_TRK-1:0] clu_linked_reg;
  reg [N_TRK*CLU_INDEX_W-1:0] clu_index_reg;

  generate
    for (i = 0; i < N_TRK; i = i + 1) begin : g_pair_result
      localparam integer PAIR_INT = i / 2;
      localparam [STEP_W-1:0] PAIR = PAIR_INT[STEP_W-1:0];
      always @(posedge clk) begin
        if (pair_write && tree_index == PAIR) begin
          clu_linked_reg[i] <= (i % 2 == 1) ? hi_inside : lo_inside;
          clu_index_reg[i*CLU_INDEX_W+:CLU_INDEX_W] <= (i % 2 == 1) ? hi_min_index : lo_min_index;
        end
      end
    end
  endgenerate

  // Muon results, one more cycle to merge the two halves. Ties go to the low
  // half, which holds the lower track indices.
  wire                   hi_wins = hi_min_key < lo_min_key;

  reg                    mu_active_reg;
  reg                    mu_first_reg;
  reg                    mu_epoch_reg;
  reg  [      KEY_W-1:0] mu_key_reg;
  reg  [TRK_INDEX_W-1:0] mu_track_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mu_active_reg <= 1'b0;
    end else begin
      mu_active_reg <= tree_active && tree_muon;
    end
  end

  always @(posedge clk) begin
    mu_first_reg <= tree_index == {STEP_W{1'b0}};
    mu_epoch_reg <= tree_epoch;
    mu_key_reg   <= hi_wins ? hi_min_key : lo_min_key;
    mu_track_reg <= {hi_wins, hi_wins ? hi_min_index : lo_min_index};
  end

  wire [CONE_W-1:0] muon_cone = mu_epoch_reg ? cfg_bank1[`BRM_CFG_MUON_CONE] : cfg_bank0[`BRM_CFG_MUON_CONE];
  wire mu_inside = !mu_key_reg[KEY_W-1] &&
      mu_key_reg[DIST2_W-1:0] <= {{(DIST2_W - CONE_W) {1'b0}}, muon_cone};

  reg [N_TRK-1:0] mu_linked_reg;

  generate
    for (i = 0; i < N_TRK; i = i + 1) begin : g_mu_result
      localparam [TRK_INDEX_W-1:0] TRACK = i;
      always @(posedge clk) begin
        if (mu_active_reg) begin
          mu_linked_reg[i] <= (mu_linked_reg[i] && !mu_first_reg) || (mu_inside && mu_track_reg == TRACK);
        end
      end
    end
  endgenerate

  // Object copy, taken in the last cycle of the input window because the next
  // region's objects arrive before this region's results are complete
  wire                   copy_load = start_dly_reg[WINDOW-2];
  wire                   out_load = start_dly_reg[LATENCY-2];

  reg  [N_TRK*OBJ_W-1:0] trk_copy_reg;
  reg  [N_CLU*OBJ_W-1:0] clu_copy_reg;
  reg  [      N_TRK-1:0] trk_valid_copy_reg;
  reg  [      N_CLU-1:0] clu_valid_copy_reg;
  reg  [      N_TRK-1:0] trk_primary_copy_reg;
  reg  [      TOK_W-1:0] tok_copy_reg;

  always @(posedge clk) begin
    if (copy_load) begin
      trk_copy_reg         <= s_trk;
      clu_copy_reg         <= s_clu;
      trk_valid_copy_reg   <= s_trk_valid;
      clu_valid_copy_reg   <= s_clu_valid;
      trk_primary_copy_reg <= s_trk_primary;
      tok_copy_reg         <= in_tok;
    end
  end

  // Output register
  reg [      N_TRK*OBJ_W-1:0] trk_out_reg;
  reg [      N_CLU*OBJ_W-1:0] clu_out_reg;
  reg [            N_TRK-1:0] trk_valid_out_reg;
  reg [            N_CLU-1:0] clu_valid_out_reg;
  reg [            N_TRK-1:0] trk_primary_out_reg;
  reg [            N_TRK-1:0] mu_linked_out_reg;
  reg [            N_TRK-1:0] clu_linked_out_reg;
  reg [N_TRK*CLU_INDEX_W-1:0] clu_index_out_reg;
  reg [            TOK_W-1:0] tok_out_reg;

  always @(posedge clk) begin
    if (out_load) begin
      trk_out_reg         <= trk_copy_reg;
      clu_out_reg         <= clu_copy_reg;
      trk_primary_out_reg <= trk_primary_copy_reg;
      mu_linked_out_reg   <= mu_linked_reg;
      clu_linked_out_reg  <= clu_linked_reg & ~mu_linked_reg;
      clu_index_out_reg   <= clu_index_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_valid_out_reg <= {N_TRK{1'b0}};
      clu_valid_out_reg <= {N_CLU{1'b0}};
      tok_out_reg       <= {TOK_W{1'b0}};
    end else if (out_load) begin
      trk_valid_out_reg <= trk_valid_copy_reg;
      clu_valid_out_reg <= clu_valid_copy_reg;
      tok_out_reg       <= tok_copy_reg;
    end
  end

  assign out_start        = start_dly_reg[LATENCY-1];
  assign out_tok          = tok_out_reg;
  assign m_trk            = trk_out_reg;
  assign m_clu            = clu_out_reg;
  assign m_trk_valid      = trk_valid_out_reg;
  assign m_clu_valid      = clu_valid_out_reg;
  assign m_trk_primary    = trk_primary_out_reg;
  assign m_trk_mu_linked  = mu_linked_out_reg;
  assign m_trk_clu_linked = clu_linked_out_reg;
  assign m_trk_clu_index  = clu_index_out_reg;

endmodule
