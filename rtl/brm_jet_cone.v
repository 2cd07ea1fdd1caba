`include "brm_defs.vh"

// The slang unused-but-set check is off for the whole module because of
// seed_cand_reg, since Verible cannot parse a pragma inside a module.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-but-set-variable"
// verilog_format: on

// Seeded-cone steps of one event on the capture bank. Each step takes three
// cycles: the distances of every candidate to the seed are registered, then
// the cone test joins the free candidates inside and the new region heads are
// picked from those left free, then the 18-way maximum of the heads gives the
// next seed. The seeds leave with the event's context after the last step.
module brm_jet_cone #(
    parameter N_CAND      = 288,
    parameter REGION_SIZE = 16,
    parameter N_JETS      = 16
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 s_cone_start,
    input  wire [                `BRM_ID_W-1:0] s_cone_id,
    input  wire [         `BRM_JET_FLAGS_W-1:0] s_cone_flags,
    input  wire [           `BRM_JET_CFG_W-1:0] s_cone_cfg,
    input  wire [N_CAND*`BRM_JET_CAND_PT_W-1:0] s_cone_pt,
    input  wire [        N_CAND*`BRM_ETA_W-1:0] s_cone_eta,
    input  wire [        N_CAND*`BRM_PHI_W-1:0] s_cone_phi,
    input  wire [                   N_CAND-1:0] s_cone_free,
    output wire                                 m_join_valid,
    output wire [                   N_CAND-1:0] m_join,
    output wire [         `BRM_JET_INDEX_W-1:0] m_join_index,
    output wire                                 m_seed_valid,
    output wire [                   N_JETS-1:0] m_seed_found,
    output wire [        N_JETS*`BRM_ETA_W-1:0] m_seed_eta,
    output wire [        N_JETS*`BRM_PHI_W-1:0] m_seed_phi,
    output wire [                `BRM_ID_W-1:0] m_seed_id,
    output wire [         `BRM_JET_FLAGS_W-1:0] m_seed_flags,
    output wire                                 m_seed_overflow
);

  localparam ID_W = `BRM_ID_W;
  localparam FLAGS_W = `BRM_JET_FLAGS_W;
  localparam PT_W = `BRM_JET_CAND_PT_W;
  localparam ANGLE_W = `BRM_ETA_W;
  localparam CONE_W = `BRM_JET_CONE_W;
  localparam INDEX_W = `BRM_JET_INDEX_W;
  localparam N_REGIONS = N_CAND / REGION_SIZE;
  localparam CAND_W = (N_CAND > 1) ? $clog2(N_CAND) : 1;
  localparam STEP_W = $clog2(N_JETS + 1);
  localparam PICK_LEVELS = $clog2(REGION_SIZE);
  localparam PICK_LEAVES = 1 << PICK_LEVELS;
  localparam MAX_LEVELS = $clog2(N_REGIONS);
  localparam [STEP_W-1:0] LAST_STEP = N_JETS[STEP_W-1:0];

  // Distances: 12 bits hold a difference of two angles, magnitudes up to
  // DIST_MAX need 8 bits, and the cone margin 18.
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

  localparam [1:0] PHASE_SEED = 2'd0;
  localparam [1:0] PHASE_DIST = 2'd1;
  localparam [1:0] PHASE_JOIN = 2'd2;

  // Step control
  reg               busy_reg;
  reg  [       1:0] phase_reg;
  reg  [STEP_W-1:0] step_reg;
  reg               join_enable_reg;
  reg               seed_valid_reg;

  wire              seed_phase = busy_reg && (phase_reg == PHASE_SEED);
  wire              dist_phase = busy_reg && (phase_reg == PHASE_DIST);
  wire              join_phase = busy_reg && (phase_reg == PHASE_JOIN);
  wire              last_seed = seed_phase && (step_reg == LAST_STEP);
  wire              seed_found;
  reg               found_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      phase_reg       <= PHASE_SEED;
      step_reg        <= {STEP_W{1'b0}};
      join_enable_reg <= 1'b0;
      seed_valid_reg  <= 1'b0;
    end else begin
      if (s_cone_start) begin
        busy_reg  <= 1'b1;
        phase_reg <= PHASE_SEED;
        step_reg  <= {STEP_W{1'b0}};
      end else if (busy_reg) begin
        case (phase_reg)
          PHASE_SEED: begin
            phase_reg <= PHASE_DIST;
            if (step_reg == LAST_STEP) begin
              busy_reg <= 1'b0;
            end
          end
          PHASE_DIST: phase_reg <= PHASE_JOIN;
          default: begin
            phase_reg <= PHASE_SEED;
            step_reg  <= step_reg + 1'b1;
          end
        endcase
      end
      join_enable_reg <= dist_phase & found_reg;
      seed_valid_reg  <= last_seed;
    end
  end

  // Event context
  reg  [    ID_W-1:0] id_reg;
  reg  [ FLAGS_W-1:0] flags_reg;
  reg  [    PT_W-1:0] seed_min_reg;
  reg  [MARGIN_W-1:0] cone_bound_reg;

  wire [    PT_W-1:0] jet_seed = s_cone_cfg[`BRM_JET_CFG_SEED];
  wire [  CONE_W-1:0] jet_cone = s_cone_cfg[`BRM_JET_CFG_CONE];

  // A region without a free candidate reads as a head of pT 0, so a JET_SEED
  // of 0 is raised to 1 to keep such a region from seeding. A free candidate
  // never has pT 0. The cone bound is -(JET_CONE + 1), so the sign of the
  // margin below is the cone test.
  always @(posedge clk) begin
    if (s_cone_start) begin
      id_reg         <= s_cone_id;
      flags_reg      <= s_cone_flags;
      seed_min_reg   <= (jet_seed == {PT_W{1'b0}}) ? {{(PT_W - 1) {1'b0}}, 1'b1} : jet_seed;
      cone_bound_reg <= {2'b11, ~jet_cone};
    end
  end

  // Seed of the step
  reg  [         ANGLE_W-1:0] seed_eta_reg;
  reg  [         ANGLE_W-1:0] seed_phi_reg;

  // Cone lanes and region heads
  wire [          N_CAND-1:0] joined;
  wire [          N_CAND-1:0] avail;
  reg  [N_REGIONS*HEAD_W-1:0] head_reg;
  wire [N_REGIONS*HEAD_W-1:0] head_next;
  wire                        head_load = s_cone_start | join_phase;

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
    for (c = 0; c < N_CAND; c = c + 1) begin : g_lane
      wire [ANGLE_W-1:0] cand_eta = s_cone_eta[c*ANGLE_W+:ANGLE_W];
      wire [ANGLE_W-1:0] cand_phi = s_cone_phi[c*ANGLE_W+:ANGLE_W];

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

      reg [MAG_W-1:0] eta_mag_reg;
      reg [MAG_W-1:0] phi_mag_reg;
      reg outside_reg;

      always @(posedge clk) begin
        eta_mag_reg <= eta_mag;
        phi_mag_reg <= phi_mag;
        outside_reg <= ~(eta_near & (phi_near | up_near | down_near));
      end

      // Cone test. The squares go in as their symmetric partial products,
      // so synthesis builds one carry-save tree for the whole sum instead of
      // two multipliers and an adder.
      wire [MARGIN_W-1:0] eta_square = square_terms(eta_mag_reg);
      wire [MARGIN_W-1:0] phi_square = square_terms(phi_mag_reg);
      wire [MARGIN_W-1:0] margin = eta_square + phi_square + cone_bound_reg;
      wire in_cone = margin[MARGIN_W-1] & ~outside_reg;

      assign joined[c] = s_cone_free[c] & in_cone & join_enable_reg;
      assign avail[c]  = s_cone_free[c] & ~joined[c];
    end

    // Region heads, a priority pick over each region's free candidates as a
    // tree of first-free merges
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
    if (head_load) begin
      head_reg <= head_next;
    end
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
  assign seed_found = (|head_valid) & ~flags_reg[`BRM_FLAG_ERROR];

  // The seed's candidate number is read only by the bound checker, which
  // checks that every seed joins its own jet. Synthesis removes it.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CAND_W-1:0] seed_cand_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (seed_phase) begin
      seed_eta_reg  <= best_eta;
      seed_phi_reg  <= best_phi;
      seed_cand_reg <= best_cand;
      found_reg     <= seed_found;
    end
  end

  // Seeds of the event so far
  reg [N_JETS-1:0] table_found_reg;
  reg [N_JETS*ANGLE_W-1:0] table_eta_reg;
  reg [N_JETS*ANGLE_W-1:0] table_phi_reg;

  generate
    for (k = 0; k < N_JETS; k = k + 1) begin : g_table
      localparam [STEP_W-1:0] STEP = k[STEP_W-1:0];
      always @(posedge clk) begin
        if (seed_phase && (step_reg == STEP)) begin
          table_found_reg[k] <= seed_found;
          table_eta_reg[k*ANGLE_W+:ANGLE_W] <= {ANGLE_W{seed_found}} & best_eta;
          table_phi_reg[k*ANGLE_W+:ANGLE_W] <= {ANGLE_W{seed_found}} & best_phi;
        end
      end
    end
  endgenerate

  // Seed output, held until the next event's seeds
  reg [N_JETS-1:0] out_found_reg;
  reg [N_JETS*ANGLE_W-1:0] out_eta_reg;
  reg [N_JETS*ANGLE_W-1:0] out_phi_reg;
  reg [ID_W-1:0] out_id_reg;
  reg [FLAGS_W-1:0] out_flags_reg;
  reg out_overflow_reg;

  always @(posedge clk) begin
    if (last_seed) begin
      out_found_reg    <= table_found_reg;
      out_eta_reg      <= table_eta_reg;
      out_phi_reg      <= table_phi_reg;
      out_id_reg       <= id_reg;
      out_flags_reg    <= flags_reg;
      out_overflow_reg <= seed_found;
    end
  end

  // Join output
  generate
    if (STEP_W >= INDEX_W) begin : g_index_cut
      assign m_join_index = step_reg[INDEX_W-1:0];
    end else begin : g_index_pad
      assign m_join_index = {{(INDEX_W - STEP_W) {1'b0}}, step_reg};
    end
  endgenerate

  assign m_join_valid    = join_phase;
  assign m_join          = joined;

  assign m_seed_valid    = seed_valid_reg;
  assign m_seed_found    = out_found_reg;
  assign m_seed_eta      = out_eta_reg;
  assign m_seed_phi      = out_phi_reg;
  assign m_seed_id       = out_id_reg;
  assign m_seed_flags    = out_flags_reg;
  assign m_seed_overflow = out_overflow_reg;

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
