`include "brm_defs.vh"

// The slang unused-but-set check is off for the whole module because of
// seed_cand_reg, since Verible cannot parse a pragma inside a module.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
// verilog_format: on

// Tau steps of one event on the frozen capture bank, with free bits of our
// own. Each step takes six cycles: the 144 lanes register the distances of
// the first half of the bank to the seed and then of the second half, the
// signal, strip and isolation tests of each half give its masks one cycle
// later, and the constituents leave the free bits. The region heads and the
// 18-way maximum of the last two cycles give the seed of the next step.
module brm_tau_cone #(
    parameter N_CAND      = 288,
    parameter REGION_SIZE = 16,
    parameter N_TAUS      = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 s_cone_start,
    input  wire [                `BRM_ID_W-1:0] s_cone_id,
    input  wire [         `BRM_JET_FLAGS_W-1:0] s_cone_flags,
    input  wire [           `BRM_TAU_CFG_W-1:0] s_cone_cfg,
    input  wire [N_CAND*`BRM_JET_CAND_PT_W-1:0] s_cone_pt,
    input  wire [        N_CAND*`BRM_ETA_W-1:0] s_cone_eta,
    input  wire [        N_CAND*`BRM_PHI_W-1:0] s_cone_phi,
    input  wire [       N_CAND*`BRM_TYPE_W-1:0] s_cone_type,
    input  wire [                   N_CAND-1:0] s_cone_free,
    output wire                                 m_mask_valid,
    output wire                                 m_mask_half,
    output wire [          `BRM_TAU_STEP_W-1:0] m_mask_step,
    output wire [                 N_CAND/2-1:0] m_mask_prong,
    output wire [                 N_CAND/2-1:0] m_mask_strip,
    output wire [                 N_CAND/2-1:0] m_mask_iso,
    output wire                                 m_step_found,
    output wire [               `BRM_ETA_W-1:0] m_step_eta,
    output wire [               `BRM_PHI_W-1:0] m_step_phi,
    output wire                                 m_done,
    output wire [                `BRM_ID_W-1:0] m_done_id,
    output wire [         `BRM_JET_FLAGS_W-1:0] m_done_flags,
    output wire [       `BRM_TAU_ISO_REL_W-1:0] m_done_iso_rel,
    output wire                                 m_done_overflow
);

  localparam ID_W = `BRM_ID_W;
  localparam FLAGS_W = `BRM_JET_FLAGS_W;
  localparam PT_W = `BRM_JET_CAND_PT_W;
  localparam ANGLE_W = `BRM_ETA_W;
  localparam TYPE_W = `BRM_TYPE_W;
  localparam CONE_W = `BRM_TAU_CONE_W;
  localparam STRIP_W = `BRM_TAU_STRIP_W;
  localparam ISO_REL_W = `BRM_TAU_ISO_REL_W;
  localparam STEP_W = `BRM_TAU_STEP_W;
  localparam HALF = N_CAND / 2;
  localparam N_REGIONS = N_CAND / REGION_SIZE;
  localparam CAND_W = (N_CAND > 1) ? $clog2(N_CAND) : 1;
  localparam PICK_LEVELS = $clog2(REGION_SIZE);
  localparam PICK_LEAVES = 1 << PICK_LEVELS;
  localparam MAX_LEVELS = $clog2(N_REGIONS);
  localparam integer LAST_TAU = N_TAUS - 1;
  localparam [STEP_W-1:0] LAST_STEP = LAST_TAU[STEP_W-1:0];

  // Distances: 12 bits hold a difference of two angles, magnitudes up to
  // DIST_MAX need 8 bits, and the cone margins 18.
  localparam DIFF_W = ANGLE_W + 1;
  localparam MAG_W = 8;
  localparam MARGIN_W = 2 * MAG_W + 2;
  localparam signed [DIFF_W-1:0] PHI_TURN = 1440;
  localparam signed [DIFF_W-1:0] DIST_MAX = `BRM_JET_DIST_MAX;
  localparam signed [DIFF_W-1:0] WRAP_LOW = PHI_TURN - DIST_MAX;
  localparam signed [DIFF_W-1:0] WRAP_HIGH = PHI_TURN + DIST_MAX;

  // Turn of 1440 modulo 2^9, added to the low bits of a wrapped difference
  localparam [MAG_W:0] TURN_UP = PHI_TURN[MAG_W:0];
  localparam [MAG_W:0] TURN_DOWN = -PHI_TURN[MAG_W:0];

  // A head is carried with its pT, eta, phi and candidate number
  localparam HEAD_W = PT_W + 2 * ANGLE_W + CAND_W;
  localparam HEAD_PHI_LSB = 0;
  localparam HEAD_ETA_LSB = ANGLE_W;
  localparam HEAD_PT_LSB = 2 * ANGLE_W;
  localparam HEAD_CAND_LSB = PT_W + 2 * ANGLE_W;

  localparam [2:0] PHASE_DIST_LOW = 3'd0;
  localparam [2:0] PHASE_DIST_HIGH = 3'd1;
  localparam [2:0] PHASE_MASK_LOW = 3'd2;
  localparam [2:0] PHASE_MASK_HIGH = 3'd3;
  localparam [2:0] PHASE_HEAD = 3'd4;
  localparam [2:0] PHASE_SEED = 3'd5;

  // Step control
  reg busy_reg;
  reg lead_reg;
  reg [2:0] phase_reg;
  reg [STEP_W-1:0] step_reg;
  reg half_reg;
  reg test_enable_reg;
  reg mask_valid_reg;
  reg mask_half_reg;
  reg done_reg;
  reg found_reg;

  wire dist_phase = busy_reg && (phase_reg == PHASE_DIST_LOW || phase_reg == PHASE_DIST_HIGH);
  wire mask_phase = busy_reg && (phase_reg == PHASE_DIST_HIGH || phase_reg == PHASE_MASK_LOW);
  wire clear_low = busy_reg && (phase_reg == PHASE_MASK_LOW);
  wire clear_high = busy_reg && (phase_reg == PHASE_MASK_HIGH);
  wire seed_phase = busy_reg && (phase_reg == PHASE_SEED);
  wire last_seed = seed_phase && !lead_reg && (step_reg == LAST_STEP);

  // The first heads are found in the start cycle itself, so the step
  // sequence enters at its seed phase with lead_reg set, and that maximum
  // gives the seed of step 0 without moving on a step.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      lead_reg        <= 1'b0;
      phase_reg       <= PHASE_SEED;
      step_reg        <= {STEP_W{1'b0}};
      half_reg        <= 1'b0;
      test_enable_reg <= 1'b0;
      mask_valid_reg  <= 1'b0;
      mask_half_reg   <= 1'b0;
      done_reg        <= 1'b0;
    end else begin
      if (s_cone_start) begin
        busy_reg  <= 1'b1;
        lead_reg  <= 1'b1;
        phase_reg <= PHASE_SEED;
        step_reg  <= {STEP_W{1'b0}};
      end else if (busy_reg) begin
        if (phase_reg == PHASE_SEED) begin
          phase_reg <= PHASE_DIST_LOW;
          lead_reg  <= 1'b0;
          if (!lead_reg) begin
            step_reg <= step_reg + 1'b1;
          end
          if (last_seed) begin
            busy_reg <= 1'b0;
          end
        end else if (phase_reg == PHASE_HEAD) begin
          phase_reg <= PHASE_SEED;
        end else begin
          phase_reg <= phase_reg + 1'b1;
        end
      end
      half_reg        <= busy_reg && (phase_reg == PHASE_DIST_LOW);
      test_enable_reg <= dist_phase && found_reg;
      mask_valid_reg  <= mask_phase;
      mask_half_reg   <= clear_low;
      done_reg        <= last_seed;
    end
  end

  // Event context
  reg  [     ID_W-1:0] id_reg;
  reg  [  FLAGS_W-1:0] flags_reg;
  reg  [     PT_W-1:0] seed_min_reg;
  reg  [ MARGIN_W-1:0] signal_bound_reg;
  reg  [ MARGIN_W-1:0] iso_bound_reg;
  reg  [  STRIP_W-1:0] strip_eta_reg;
  reg  [  STRIP_W-1:0] strip_phi_reg;
  reg  [ISO_REL_W-1:0] iso_rel_reg;

  wire [     PT_W-1:0] tau_seed = s_cone_cfg[`BRM_TAU_CFG_SEED];
  wire [   CONE_W-1:0] tau_signal = s_cone_cfg[`BRM_TAU_CFG_SIGNAL];
  wire [   CONE_W-1:0] tau_iso = s_cone_cfg[`BRM_TAU_CFG_ISO];

  // A region without a free charged candidate reads as a head of pT 0, so a
  // TAU_SEED of 0 is raised to 1 to keep such a region from seeding. The
  // cone bounds are -(cone + 1), so the sign of a margin is its cone test.
  always @(posedge clk) begin
    if (s_cone_start) begin
      id_reg           <= s_cone_id;
      flags_reg        <= s_cone_flags;
      seed_min_reg     <= (tau_seed == {PT_W{1'b0}}) ? {{(PT_W - 1) {1'b0}}, 1'b1} : tau_seed;
      signal_bound_reg <= {2'b11, ~tau_signal};
      iso_bound_reg    <= {2'b11, ~tau_iso};
      strip_eta_reg    <= s_cone_cfg[`BRM_TAU_CFG_STRIP_ETA];
      strip_phi_reg    <= s_cone_cfg[`BRM_TAU_CFG_STRIP_PHI];
      iso_rel_reg      <= s_cone_cfg[`BRM_TAU_CFG_ISO_REL];
    end
  end

  // Seed of the step, and our own free bits
  reg [ANGLE_W-1:0] seed_eta_reg;
  reg [ANGLE_W-1:0] seed_phi_reg;
  reg [ N_CAND-1:0] free_reg;

  // Masks of the half whose tests ran in the last cycle
  reg [   HALF-1:0] prong_reg;
  reg [   HALF-1:0] strip_reg;
  reg [   HALF-1:0] iso_reg;

  // Difference within -DIST_MAX to DIST_MAX, where DIST_MAX is 2^8 - 1
  function within_clip(input [DIFF_W-1:0] diff);
    within_clip = (diff[DIFF_W-1:MAG_W] == {(DIFF_W - MAG_W) {1'b0}}) |
                  ((&diff[DIFF_W-1:MAG_W]) & (|diff[MAG_W-1:0]));
  endfunction

  // Sum of x_i at 2^2i and x_i x_j at 2^(i+j+1) for i < j, which is x^2
  function [MARGIN_W-1:0] square_terms(input [MAG_W-1:0] x);
    integer i;
    integer j;
    begin
      square_terms = {MARGIN_W{1'b0}};
      for (i = 0; i < MAG_W; i = i + 1) begin
        square_terms = square_terms + ({{(MARGIN_W - 1) {1'b0}}, x[i]} << (2 * i));
        for (j = i + 1; j < MAG_W; j = j + 1) begin
          square_terms = square_terms + ({{(MARGIN_W - 1) {1'b0}}, x[i] & x[j]} << (i + j + 1));
        end
      end
    end
  endfunction

  genvar c;
  genvar r;
  genvar k;
  generate
    for (c = 0; c < HALF; c = c + 1) begin : g_lane
      localparam integer HIGH = c + HALF;

      // Half select
      wire [ANGLE_W-1:0] cand_eta = half_reg ? s_cone_eta[HIGH*ANGLE_W+:ANGLE_W] :
                                               s_cone_eta[c*ANGLE_W+:ANGLE_W];
      wire [ANGLE_W-1:0] cand_phi = half_reg ? s_cone_phi[HIGH*ANGLE_W+:ANGLE_W] :
                                               s_cone_phi[c*ANGLE_W+:ANGLE_W];
      wire [TYPE_W-1:0] cand_type = half_reg ? s_cone_type[HIGH*TYPE_W+:TYPE_W] :
                                               s_cone_type[c*TYPE_W+:TYPE_W];
      wire cand_free = half_reg ? free_reg[HIGH] : free_reg[c];

      // Distances to the seed
      wire [DIFF_W-1:0] eta_diff = {cand_eta[ANGLE_W-1], cand_eta} -
                                   {seed_eta_reg[ANGLE_W-1], seed_eta_reg};
      wire [DIFF_W-1:0] phi_diff = {cand_phi[ANGLE_W-1], cand_phi} -
                                   {seed_phi_reg[ANGLE_W-1], seed_phi_reg};

      // Clip and wrap
      wire eta_near = within_clip(eta_diff);
      wire phi_near = within_clip(phi_diff);
      wire up_near = ($signed(phi_diff) >= -WRAP_HIGH) && ($signed(phi_diff) <= -WRAP_LOW);
      wire down_near = ($signed(phi_diff) >= WRAP_LOW) && ($signed(phi_diff) <= WRAP_HIGH);

      // Of phi_diff and phi_diff +- 1440 at most one is within the clip, and
      // it is the wrapped difference whenever that one is near. We keep only
      // its low 9 bits, so the turn is added modulo 2^9.
      wire [MAG_W:0] phi_turn = up_near ? TURN_UP : (down_near ? TURN_DOWN : {(MAG_W + 1) {1'b0}});
      wire [MAG_W:0] phi_wrap = phi_diff[MAG_W:0] + phi_turn;
      wire [MAG_W-1:0] eta_mag = eta_diff[MAG_W] ? -eta_diff[MAG_W-1:0] : eta_diff[MAG_W-1:0];
      wire [MAG_W-1:0] phi_mag = phi_wrap[MAG_W] ? -phi_wrap[MAG_W-1:0] : phi_wrap[MAG_W-1:0];

      // Type rules, with the free bit of the candidate
      wire charged = (cand_type == `BRM_TYPE_CHARGED) || (cand_type == `BRM_TYPE_ELECTRON);
      wire photon = cand_type == `BRM_TYPE_PHOTON;
      wire isolating = charged || (cand_type == `BRM_TYPE_MUON);

      reg [MAG_W-1:0] eta_mag_reg;
      reg [MAG_W-1:0] phi_mag_reg;
      reg inside_reg;
      reg prong_able_reg;
      reg strip_able_reg;
      reg iso_able_reg;

      always @(posedge clk) begin
        eta_mag_reg    <= eta_mag;
        phi_mag_reg    <= phi_mag;
        inside_reg     <= eta_near & (phi_near | up_near | down_near);
        prong_able_reg <= cand_free & charged;
        strip_able_reg <= cand_free & photon;
        iso_able_reg   <= isolating;
      end

      // Cone tests. The squares go in as their symmetric partial products,
      // so synthesis builds one carry-save tree for each sum with its bound
      // instead of two multipliers and an adder.
      wire [MARGIN_W-1:0] signal_margin = square_terms(
          eta_mag_reg
      ) + square_terms(
          phi_mag_reg
      ) + signal_bound_reg;
      wire [MARGIN_W-1:0] iso_margin = square_terms(
          eta_mag_reg
      ) + square_terms(
          phi_mag_reg
      ) + iso_bound_reg;
      wire in_strip = (eta_mag_reg <= strip_eta_reg) && (phi_mag_reg <= strip_phi_reg);
      wire tested = test_enable_reg & inside_reg;

      wire prong = tested & prong_able_reg & signal_margin[MARGIN_W-1];
      wire strip = tested & strip_able_reg & in_strip;
      wire iso = tested & iso_able_reg & iso_margin[MARGIN_W-1] & ~prong;

      always @(posedge clk) begin
        prong_reg[c] <= prong;
        strip_reg[c] <= strip;
        iso_reg[c]   <= iso;
      end
    end
  endgenerate

  // Free bits. The prongs and strip photons of each half leave in the cycle
  // its masks go out.
  always @(posedge clk) begin
    if (s_cone_start) begin
      free_reg <= s_cone_free;
    end else begin
      if (clear_low) begin
        free_reg[HALF-1:0] <= free_reg[HALF-1:0] & ~(prong_reg | strip_reg);
      end
      if (clear_high) begin
        free_reg[N_CAND-1:HALF] <= free_reg[N_CAND-1:HALF] & ~(prong_reg | strip_reg);
      end
    end
  end

  // Region heads. The start cycle reads the bank's free bits directly. The
  // heads are registered every cycle, because only the seed phase reads them.
  wire [          N_CAND-1:0] avail;
  reg  [N_REGIONS*HEAD_W-1:0] head_reg;
  wire [N_REGIONS*HEAD_W-1:0] head_next;

  generate
    for (c = 0; c < N_CAND; c = c + 1) begin : g_avail
      wire [TYPE_W-1:0] cand_type = s_cone_type[c*TYPE_W+:TYPE_W];
      wire charged = (cand_type == `BRM_TYPE_CHARGED) || (cand_type == `BRM_TYPE_ELECTRON);
      assign avail[c] = (s_cone_start ? s_cone_free[c] : free_reg[c]) & charged;
    end

    // Priority pick over each region's free charged candidates as a tree of
    // first-free merges
    for (r = 0; r < N_REGIONS; r = r + 1) begin : g_region
      wire [2*PICK_LEAVES-1:1] node_any;
      wire [2*PICK_LEAVES*HEAD_W-1:HEAD_W] node_head;

      for (k = PICK_LEAVES; k < 2 * PICK_LEAVES; k = k + 1) begin : g_leaf
        localparam integer CAND = r * REGION_SIZE + k - PICK_LEAVES;
        if (k - PICK_LEAVES < REGION_SIZE) begin : g_cand
          localparam [CAND_W-1:0] CAND_NUMBER = CAND[CAND_W-1:0];
          assign node_any[k] = avail[CAND];
          assign node_head[k*HEAD_W+:HEAD_W] = {
            CAND_NUMBER,
            s_cone_pt[CAND*PT_W+:PT_W],
            s_cone_eta[CAND*ANGLE_W+:ANGLE_W],
            s_cone_phi[CAND*ANGLE_W+:ANGLE_W]
          };
        end else begin : g_pad
          assign node_any[k] = 1'b0;
          assign node_head[k*HEAD_W+:HEAD_W] = {HEAD_W{1'b0}};
        end
      end

      for (k = 1; k < PICK_LEAVES; k = k + 1) begin : g_node
        wire left_any = node_any[2*k];
        assign node_any[k] = left_any | node_any[2*k+1];
        assign node_head[k*HEAD_W+:HEAD_W] = left_any ? node_head[2*k*HEAD_W+:HEAD_W] :
                                                        node_head[(2*k+1)*HEAD_W+:HEAD_W];
      end

      // An empty region reads as pT 0
      wire [HEAD_W-1:0] root_head = node_head[HEAD_W+:HEAD_W];
      assign head_next[r*HEAD_W+:HEAD_W] = {
        root_head[HEAD_CAND_LSB+:CAND_W],
        {PT_W{node_any[1]}} & root_head[HEAD_PT_LSB+:PT_W],
        root_head[HEAD_ETA_LSB+:ANGLE_W],
        root_head[HEAD_PHI_LSB+:ANGLE_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    head_reg <= head_next;
  end

  // Seed maximum, a tree that keeps the lower region on a tie. Level l holds
  // ceil(N_REGIONS / 2^l) nodes, and an odd one out is passed up unchanged.
  function integer level_nodes(input integer level);
    level_nodes = (N_REGIONS + (1 << level) - 1) >>> level;
  endfunction

  function integer level_base(input integer level);
    integer i;
    begin
      level_base = 0;
      for (i = 0; i < level; i = i + 1) begin
        level_base = level_base + level_nodes(i);
      end
    end
  endfunction

  localparam TREE_NODES = level_base(MAX_LEVELS + 1);
  localparam ROOT = level_base(MAX_LEVELS);

  // The root's pT is not needed, because the found bit comes from the heads
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TREE_NODES*HEAD_W-1:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        N_REGIONS-1:0] head_valid;

  generate
    for (r = 0; r < N_REGIONS; r = r + 1) begin : g_head
      wire [PT_W-1:0] head_pt = head_reg[r*HEAD_W+HEAD_PT_LSB+:PT_W];
      assign head_valid[r] = head_pt >= seed_min_reg;
      assign tree[r*HEAD_W+:HEAD_W] = head_reg[r*HEAD_W+:HEAD_W];
    end

    for (k = 0; k < MAX_LEVELS; k = k + 1) begin : g_level
      localparam integer IN_NODES = level_nodes(k);
      localparam integer IN_BASE = level_base(k);
      localparam integer OUT_BASE = level_base(k + 1);
      for (r = 0; r < level_nodes(k + 1); r = r + 1) begin : g_node
        wire [HEAD_W-1:0] left = tree[(IN_BASE+2*r)*HEAD_W+:HEAD_W];
        if (2 * r + 1 < IN_NODES) begin : g_pair
          wire [HEAD_W-1:0] right = tree[(IN_BASE+2*r+1)*HEAD_W+:HEAD_W];
          wire take_right = right[HEAD_PT_LSB+:PT_W] > left[HEAD_PT_LSB+:PT_W];
          assign tree[(OUT_BASE+r)*HEAD_W+:HEAD_W] = take_right ? right : left;
        end else begin : g_pass
          assign tree[(OUT_BASE+r)*HEAD_W+:HEAD_W] = left;
        end
      end
    end
  endgenerate

  wire [ANGLE_W-1:0] best_eta = tree[ROOT*HEAD_W+HEAD_ETA_LSB+:ANGLE_W];
  wire [ANGLE_W-1:0] best_phi = tree[ROOT*HEAD_W+HEAD_PHI_LSB+:ANGLE_W];
  wire [ CAND_W-1:0] best_cand = tree[ROOT*HEAD_W+HEAD_CAND_LSB+:CAND_W];

  // Any valid head means the maximum is valid, so the found bit comes from
  // the heads alongside the tree. A flagged event never seeds.
  wire               seed_found = (|head_valid) & ~flags_reg[`BRM_FLAG_ERROR];

  // The seed's candidate number is read only by the bound checker, which
  // checks that every seed is a prong of its own tau. Synthesis removes it.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ CAND_W-1:0] seed_cand_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                overflow_reg;

  // The seed that the last maximum finds is that of a ninth step, so it
  // decides the overflow bit instead.
  always @(posedge clk) begin
    if (seed_phase && !last_seed) begin
      seed_eta_reg  <= {ANGLE_W{seed_found}} & best_eta;
      seed_phi_reg  <= {ANGLE_W{seed_found}} & best_phi;
      seed_cand_reg <= best_cand;
      found_reg     <= seed_found;
    end
    if (last_seed) begin
      overflow_reg <= seed_found;
    end
  end

  assign m_mask_valid    = mask_valid_reg;
  assign m_mask_half     = mask_half_reg;
  assign m_mask_step     = step_reg;
  assign m_mask_prong    = prong_reg;
  assign m_mask_strip    = strip_reg;
  assign m_mask_iso      = iso_reg;
  assign m_step_found    = found_reg;
  assign m_step_eta      = seed_eta_reg;
  assign m_step_phi      = seed_phi_reg;

  assign m_done          = done_reg;
  assign m_done_id       = id_reg;
  assign m_done_flags    = flags_reg;
  assign m_done_iso_rel  = iso_rel_reg;
  assign m_done_overflow = overflow_reg;

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
