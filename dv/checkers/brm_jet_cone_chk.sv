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
    input logic [N_CAND-1:0] s_cone_free,
    input logic m_join_valid,
    input logic [N_CAND-1:0] m_join,
    input logic [`BRM_JET_INDEX_W-1:0] m_join_index,
    input logic m_seed_valid,
    input logic [N_JETS-1:0] m_seed_found,
    input logic m_seed_overflow,
    input logic busy,
    input logic seed_phase,
    input logic found,
    input logic [$clog2(N_CAND)-1:0] seed_cand,
    input logic [N_CAND/REGION_SIZE*(`BRM_JET_CAND_PT_W+2*`BRM_ETA_W+$clog2(N_CAND))-1:0] head,
    input logic [`BRM_JET_CAND_PT_W-1:0] seed_min
);

  localparam int PT_W = `BRM_JET_CAND_PT_W;
  localparam int N_REGIONS = N_CAND / REGION_SIZE;
  localparam int HEAD_W = PT_W + 2 * `BRM_ETA_W + $clog2(N_CAND);
  localparam int HEAD_PT_LSB = 2 * `BRM_ETA_W;
  localparam int SEED_DELAY = 2 + 3 * N_JETS;
  localparam int CYCLE_W = $clog2(SEED_DELAY + 2);
  localparam logic [CYCLE_W-1:0] SEED_CYCLE = CYCLE_W'(SEED_DELAY);

  default clocking cb @(posedge clk);
  endclocking

  // Event tracking
  logic [CYCLE_W-1:0] since_start_reg;
  logic tracking_reg;
  logic flagged_reg;
  logic [15:0] cone_reg;
  logic [N_CAND-1:0] joined_reg;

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

  // Seed ties between regions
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
    .s_cone_free(s_cone_free),
    .m_join_valid(m_join_valid),
    .m_join(m_join),
    .m_join_index(m_join_index),
    .m_seed_valid(m_seed_valid),
    .m_seed_found(m_seed_found),
    .m_seed_overflow(m_seed_overflow),
    .busy(busy_reg),
    .seed_phase(seed_phase),
    .found(found_reg),
    .seed_cand(seed_cand_reg),
    .head(head_reg),
    .seed_min(seed_min_reg)
);
`default_nettype wire
