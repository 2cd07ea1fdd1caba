`default_nettype none
`include "brm_defs.vh"

// Bound checks of the jet cone steps
module brm_jet_cone_chk #(
    parameter int N_CAND = 288,
    parameter int REGION_SIZE = 16,
    parameter int N_JETS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic s_cone_start,
    input logic [`BRM_JET_FLAGS_W-1:0] s_cone_flags,
    input logic [`BRM_JET_CFG_W-1:0] s_cone_cfg,
    input logic [N_CAND*`BRM_JET_CAND_PT_W-1:0] s_cone_pt,
    input logic [N_CAND*`BRM_ETA_W-1:0] s_cone_eta,
    input logic [N_CAND*`BRM_PHI_W-1:0] s_cone_phi,
    input logic [N_CAND-1:0] s_cone_free,
    input logic m_join_valid,
    input logic [N_CAND-1:0] m_join,
    input logic [`BRM_JET_INDEX_W-1:0] m_join_index,
    input logic m_seed_valid,
    input logic [N_JETS-1:0] m_seed_found,
    input logic [N_JETS*`BRM_ETA_W-1:0] m_seed_eta,
    input logic [N_JETS*`BRM_PHI_W-1:0] m_seed_phi,
    input logic m_seed_overflow,
    input logic busy,
    input logic seed_phase,
    input logic found,
    input logic [$clog2(N_CAND)-1:0] seed_cand,
    input logic [`BRM_ETA_W-1:0] seed_eta,
    input logic [`BRM_PHI_W-1:0] seed_phi,
    input logic [N_CAND/REGION_SIZE*(`BRM_JET_CAND_PT_W+2*`BRM_ETA_W+$clog2(N_CAND))-1:0] head,
    input logic [`BRM_JET_CAND_PT_W-1:0] seed_min
);

  localparam int PT_W = `BRM_JET_CAND_PT_W;
  localparam int ANGLE_W = `BRM_ETA_W;
  localparam int INDEX_W = `BRM_JET_INDEX_W;
  localparam int N_REGIONS = N_CAND / REGION_SIZE;
  localparam int HEAD_W = PT_W + 2 * `BRM_ETA_W + $clog2(N_CAND);
  localparam int HEAD_PT_LSB = 2 * `BRM_ETA_W;
  localparam int SEED_DELAY = 2 + 3 * N_JETS;
  localparam int CYCLE_W = $clog2(SEED_DELAY + 2);
  localparam logic [CYCLE_W-1:0] SEED_CYCLE = CYCLE_W'(SEED_DELAY);
  localparam int SPACING_W = $clog2(`BRM_EVENT_PERIOD + 2);

  default clocking cb @(posedge clk);
  endclocking

  // Event tracking
  logic [CYCLE_W-1:0] since_start_reg;
  logic tracking_reg;
  logic flagged_reg;
  logic [15:0] cone_reg;
  logic [N_CAND-1:0] joined_reg;
  logic [N_CAND*INDEX_W-1:0] jet_of_reg;
  logic [N_CAND-1:0] left_reg;
  logic [N_CAND*PT_W-1:0] pt_reg;
  logic [N_CAND*ANGLE_W-1:0] eta_reg;
  logic [N_CAND*ANGLE_W-1:0] phi_reg;
  logic [PT_W-1:0] jet_seed_reg;
  logic [SPACING_W-1:0] spacing_reg;
  logic [SPACING_W-1:0] gap_reg;
  logic all_found_reg;
  logic back_to_back_reg;

  wire [CYCLE_W-1:0] since_start = s_cone_start ? '0 : since_start_reg;
  wire in_event = s_cone_start | tracking_reg;
  wire                join_cycle = in_event && (since_start >= 3) &&
                                   (since_start < SEED_CYCLE) && ((since_start % 3) == 0);
  wire [31:0] step = (32'(since_start) - 3) / 3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start_reg <= '0;
      tracking_reg    <= 1'b0;
      joined_reg      <= '0;
    end else begin
      if (in_event) begin
        since_start_reg <= since_start + 1'b1;
        tracking_reg    <= (since_start < SEED_CYCLE);
      end
      if (s_cone_start) begin
        joined_reg  <= m_join_valid ? m_join : '0;
        flagged_reg <= s_cone_flags[`BRM_FLAG_ERROR];
        cone_reg    <= s_cone_cfg[`BRM_JET_CFG_CONE];
      end else if (m_join_valid) begin
        joined_reg <= joined_reg | m_join;
      end
    end
  end

  // Bank copy of the event, with the free bits that the joins leave
  always_ff @(posedge clk) begin
    if (s_cone_start) begin
      left_reg     <= s_cone_free;
      pt_reg       <= s_cone_pt;
      eta_reg      <= s_cone_eta;
      phi_reg      <= s_cone_phi;
      jet_seed_reg <= s_cone_cfg[`BRM_JET_CFG_SEED];
    end else if (m_join_valid) begin
      left_reg <= left_reg & ~m_join;
    end
    for (int c = 0; c < N_CAND; c++) begin
      if (m_join_valid && m_join[c]) jet_of_reg[c*INDEX_W+:INDEX_W] <= m_join_index;
    end
  end

  // Start spacing and full seed lists of consecutive events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing_reg      <= '1;
      gap_reg          <= '1;
      all_found_reg    <= 1'b0;
      back_to_back_reg <= 1'b0;
    end else begin
      if (s_cone_start) begin
        spacing_reg <= '0;
        gap_reg     <= spacing_reg;
      end else if (spacing_reg != '1) begin
        spacing_reg <= spacing_reg + 1'b1;
      end
      if (m_seed_valid) begin
        all_found_reg <= &m_seed_found;
        back_to_back_reg <= all_found_reg && (&m_seed_found) &&
                            (int'(gap_reg) == `BRM_EVENT_PERIOD - 1);
      end
    end
  end

  // Cone test from the two positions, with the phi wrap and the clip
  function automatic int phi_delta(logic [ANGLE_W-1:0] cand, logic [ANGLE_W-1:0] seed);
    int delta;
    delta = int'(signed'(cand)) - int'(signed'(seed));
    if (delta > 719) delta -= 1440;
    else if (delta < -720) delta += 1440;
    return delta;
  endfunction

  function automatic logic in_cone(int deta, int dphi, logic [15:0] cone);
    return deta >= -255 && deta <= 255 && dphi >= -255 && dphi <= 255 &&
        deta * deta + dphi * dphi <= int'(cone);
  endfunction

  // Every constituent against the seed that its jet reports
  function automatic logic constituents_in_cone();
    int jet;
    int deta;
    int dphi;
    for (int c = 0; c < N_CAND; c++) begin
      if (joined_reg[c]) begin
        jet = int'(jet_of_reg[c*INDEX_W+:INDEX_W]);
        if (jet >= N_JETS || !m_seed_found[jet]) return 1'b0;
        deta = int'(signed'(eta_reg[c*ANGLE_W+:ANGLE_W])) -
            int'(signed'(m_seed_eta[jet*ANGLE_W+:ANGLE_W]));
        dphi = phi_delta(phi_reg[c*ANGLE_W+:ANGLE_W], m_seed_phi[jet*ANGLE_W+:ANGLE_W]);
        if (!in_cone(deta, dphi, cone_reg)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A free candidate at or above the raised JET_SEED after the last step
  function automatic logic seed_left();
    logic [PT_W-1:0] minimum;
    minimum = (jet_seed_reg == '0) ? PT_W'(1) : jet_seed_reg;
    for (int c = 0; c < N_CAND; c++) begin
      if (left_reg[c] && pt_reg[c*PT_W+:PT_W] >= minimum) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Cone corners of a join step, against the seed of the step
  logic join_wrap;
  logic join_clip_edge;
  logic join_past_clip;
  logic join_corner_wrap;

  always_comb begin
    int deta;
    int dphi;
    int raw;
    int regions;
    join_wrap = 1'b0;
    join_clip_edge = 1'b0;
    join_past_clip = 1'b0;
    regions = 0;
    if (m_join_valid && found) begin
      for (int c = 0; c < N_CAND; c++) begin
        if (s_cone_free[c]) begin
          deta = int'(signed'(s_cone_eta[c*ANGLE_W+:ANGLE_W])) - int'(signed'(seed_eta));
          raw  = int'(signed'(s_cone_phi[c*ANGLE_W+:ANGLE_W])) - int'(signed'(seed_phi));
          dphi = phi_delta(s_cone_phi[c*ANGLE_W+:ANGLE_W], seed_phi);
          if (m_join[c] && dphi != raw) join_wrap = 1'b1;
          if (m_join[c] && (deta == 255 || deta == -255 || dphi == 255 || dphi == -255))
            join_clip_edge = 1'b1;
          if (!m_join[c] && (((deta inside {[256 : 511], [-511 : -256]}) && dphi == 0) ||
                             ((dphi inside {[256 : 511], [-511 : -256]}) && deta == 0)))
            join_past_clip = 1'b1;
        end
      end
      for (int r = 0; r < N_REGIONS; r++) begin
        if (|m_join[r*REGION_SIZE+:REGION_SIZE]) regions++;
      end
    end
    join_corner_wrap = join_wrap && regions >= 4;
  end

  // Seed ties between regions
  function automatic logic [PT_W-1:0] head_max(logic [N_REGIONS*HEAD_W-1:0] heads);
    logic [PT_W-1:0] best;
    best = '0;
    for (int r = 0; r < N_REGIONS; r++) begin
      if (heads[r*HEAD_W+HEAD_PT_LSB+:PT_W] > best) best = heads[r*HEAD_W+HEAD_PT_LSB+:PT_W];
    end
    return best;
  endfunction

  function automatic logic head_tie(logic [N_REGIONS*HEAD_W-1:0] heads, logic [PT_W-1:0] minimum);
    logic [PT_W-1:0] best;
    int count;
    best  = '0;
    count = 0;
    for (int r = 0; r < N_REGIONS; r++) begin
      if (heads[r*HEAD_W+HEAD_PT_LSB+:PT_W] > best) best = heads[r*HEAD_W+HEAD_PT_LSB+:PT_W];
    end
    for (int r = 0; r < N_REGIONS; r++) begin
      if (heads[r*HEAD_W+HEAD_PT_LSB+:PT_W] == best) count++;
    end
    return (best >= minimum) && (count > 1);
  endfunction

  wire [PT_W-1:0] best_head = head_max(head);

  // Free candidates
  function automatic logic free_has_pt(logic [N_CAND-1:0] free, logic [N_CAND*PT_W-1:0] pt);
    for (int c = 0; c < N_CAND; c++) begin
      if (free[c] && (pt[c*PT_W+:PT_W] == '0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Input contract
  a_start_spacing :
  assert property (disable iff (!rst_n) s_cone_start |-> !tracking_reg);

  a_free_has_pt :
  assert property (disable iff (!rst_n) busy |-> free_has_pt(s_cone_free, s_cone_pt));

  // Joins
  a_join_only_free :
  assert property (disable iff (!rst_n) (m_join & ~s_cone_free) == '0);

  a_join_once :
  assert property (disable iff (!rst_n) (tracking_reg && !s_cone_start) |->
                   (m_join & joined_reg) == '0);

  a_join_in_step :
  assert property (disable iff (!rst_n) !m_join_valid |-> m_join == '0);

  a_join_schedule :
  assert property (disable iff (!rst_n) m_join_valid == join_cycle);

  a_join_index :
  assert property (disable iff (!rst_n) m_join_valid |->
                   (int'(m_join_index) < N_JETS) && (32'(m_join_index) == step));

  a_seed_joins :
  assert property (disable iff (!rst_n) (m_join_valid && found) |-> m_join[seed_cand]);

  a_flagged_no_join :
  assert property (disable iff (!rst_n) (tracking_reg && flagged_reg) |-> m_join == '0);

  a_join_in_cone :
  assert property (disable iff (!rst_n) m_seed_valid |-> constituents_in_cone());

  // Seeds
  a_seed_valid_time :
  assert property (disable iff (!rst_n) m_seed_valid == (in_event && since_start == SEED_CYCLE));

  a_seed_valid_after_start :
  assert property (disable iff (!rst_n) s_cone_start |-> ##SEED_DELAY m_seed_valid);

  a_steps_end :
  assert property (disable iff (!rst_n) busy |-> (in_event && since_start < SEED_CYCLE));

  a_seeds_in_order :
  assert property (disable iff (!rst_n) m_seed_valid |->
                   ((m_seed_found & (m_seed_found + 1'b1)) == '0));

  a_overflow_full :
  assert property (disable iff (!rst_n) (m_seed_valid && m_seed_overflow) |-> &m_seed_found);

  a_overflow_left :
  assert property (disable iff (!rst_n) (m_seed_valid && !flagged_reg && seed_left()) |->
                   m_seed_overflow);

  a_overflow_only_left :
  assert property (disable iff (!rst_n) (m_seed_valid && m_seed_overflow) |-> seed_left());

  a_flagged_no_seed :
  assert property (disable iff (!rst_n) (m_seed_valid && flagged_reg) |->
                   (m_seed_found == '0) && !m_seed_overflow);

  // Cover points
  c_jet_cone_seed_tie :
  cover property (disable iff (!rst_n) seed_phase && head_tie(head, seed_min));

  c_jet_cone_overflow :
  cover property (disable iff (!rst_n) m_seed_valid && m_seed_overflow);

  c_jet_cone_step_without_seed :
  cover property (disable iff (!rst_n) m_join_valid && !found && !flagged_reg);

  c_jet_cone_zero :
  cover property (disable iff (!rst_n) m_join_valid && found && (cone_reg == '0));

  c_jet_cone_widest :
  cover property (disable iff (!rst_n) m_join_valid && found && (cone_reg == '1));

  c_jet_cone_seed_at_threshold :
  cover property (disable iff (!rst_n) seed_phase && !flagged_reg && seed_min > 1 &&
                  best_head == seed_min);

  c_jet_cone_head_below_threshold :
  cover property (disable iff (!rst_n) seed_phase && !flagged_reg && seed_min > 1 &&
                  best_head == seed_min - 1'b1);

  c_jet_cone_join_across_wrap :
  cover property (disable iff (!rst_n) join_wrap);

  c_jet_cone_join_at_clip :
  cover property (disable iff (!rst_n) join_clip_edge);

  c_jet_cone_past_clip :
  cover property (disable iff (!rst_n) join_past_clip);

  c_jet_cone_corner_at_wrap :
  cover property (disable iff (!rst_n) join_corner_wrap);

  c_jet_cone_flag_blocks_seed :
  cover property (disable iff (!rst_n) seed_phase && flagged_reg && best_head >= seed_min);

  c_jet_cone_empty_event :
  cover property (disable iff (!rst_n) m_seed_valid && !flagged_reg && m_seed_found == '0);

  c_jet_cone_back_to_back_full :
  cover property (disable iff (!rst_n) back_to_back_reg);

endmodule

bind brm_jet_cone brm_jet_cone_chk #(
    .N_CAND(N_CAND),
    .REGION_SIZE(REGION_SIZE),
    .N_JETS(N_JETS)
) u_jet_cone_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_cone_start(s_cone_start),
    .s_cone_flags(s_cone_flags),
    .s_cone_cfg(s_cone_cfg),
    .s_cone_pt(s_cone_pt),
    .s_cone_eta(s_cone_eta),
    .s_cone_phi(s_cone_phi),
    .s_cone_free(s_cone_free),
    .m_join_valid(m_join_valid),
    .m_join(m_join),
    .m_join_index(m_join_index),
    .m_seed_valid(m_seed_valid),
    .m_seed_found(m_seed_found),
    .m_seed_eta(m_seed_eta),
    .m_seed_phi(m_seed_phi),
    .m_seed_overflow(m_seed_overflow),
    .busy(busy_reg),
    .seed_phase(seed_phase),
    .found(found_reg),
    .seed_cand(seed_cand_reg),
    .seed_eta(seed_eta_reg),
    .seed_phi(seed_phi_reg),
    .head(head_reg),
    .seed_min(seed_min_reg)
);
`default_nettype wire
