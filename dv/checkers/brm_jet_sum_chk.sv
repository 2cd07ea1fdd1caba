`default_nettype none
`include "brm_defs.vh"

// Bound checker for brm_jet_sum
module brm_jet_sum_chk #(
    parameter int N_STREAMS = 6,
    parameter int N_BEATS   = 48,
    parameter int N_JETS    = 16
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  s_seed_valid,
    input wire [                    N_JETS-1:0] s_seed_found,
    input wire                                  s_feed_valid,
    input wire [                 N_STREAMS-1:0] s_feed_joined,
    input wire [N_STREAMS*`BRM_JET_INDEX_W-1:0] s_feed_index,
    input wire                                  m_sum_valid,
    input wire [  N_JETS*`BRM_JET_PT_SUM_W-1:0] m_sum_pt,
    input wire [     N_JETS*`BRM_JET_MOM_W-1:0] m_sum_eta,
    input wire [     N_JETS*`BRM_JET_MOM_W-1:0] m_sum_phi,
    input wire [   N_JETS*`BRM_JET_COUNT_W-1:0] m_sum_count,
    input wire [                    N_JETS-1:0] m_sum_found
);

  localparam int INDEX_W = `BRM_JET_INDEX_W;
  localparam int COUNT_W = `BRM_JET_COUNT_W;
  localparam int SUM_W = `BRM_JET_PT_SUM_W;
  localparam int N_CAND = N_STREAMS * N_BEATS;
  localparam int SUM_DELAY = N_BEATS + 9;
  localparam int SPACING = `BRM_EVENT_PERIOD;
  localparam int PT_CLAMP = 1 << (`BRM_JET_PT_W + `BRM_JET_PT_SHIFT);

  default clocking cb @(posedge clk);
  endclocking

  // Seeds of the event being fed
  logic [N_JETS-1:0] found_reg;
  always @(posedge clk) begin
    if (s_seed_valid) found_reg <= s_seed_found;
  end
  wire [N_JETS-1:0] found = s_seed_valid ? s_seed_found : found_reg;

  // Cycles since the last seeds, held at the top
  int seed_age;
  always @(posedge clk) begin
    if (!rst_n) seed_age <= SUM_DELAY + 1;
    else if (s_seed_valid) seed_age <= 1;
    else if (seed_age <= SUM_DELAY) seed_age <= seed_age + 1;
  end

  int total_count;
  bit count_over;
  bit lost_count;
  bit clamp_seen;
  bit full_jet;
  always_comb begin
    total_count = 0;
    count_over = 1'b0;
    lost_count = 1'b0;
    clamp_seen = 1'b0;
    full_jet = 1'b0;
    for (int k = 0; k < N_JETS; k++) begin
      total_count += int'(m_sum_count[k*COUNT_W+:COUNT_W]);
      count_over |= int'(m_sum_count[k*COUNT_W+:COUNT_W]) > N_CAND;
      lost_count |= !m_sum_found[k] && (m_sum_count[k*COUNT_W+:COUNT_W] != '0);
      clamp_seen |= int'(m_sum_pt[k*SUM_W+:SUM_W]) >= PT_CLAMP;
      full_jet |= int'(m_sum_count[k*COUNT_W+:COUNT_W]) == N_CAND;
    end
  end

  // Schedule
  a_sum_time :
  assert property (disable iff (!rst_n) s_seed_valid |-> ##SUM_DELAY m_sum_valid);

  a_sum_origin :
  assert property (disable iff (!rst_n) m_sum_valid |-> seed_age == SUM_DELAY);

  a_feed_rows :
  assert property (disable iff (!rst_n)
    s_seed_valid |-> s_feed_valid [* N_BEATS] ##1 !s_feed_valid);

  a_feed_start :
  assert property (disable iff (!rst_n) $rose(s_feed_valid) |-> s_seed_valid);

  a_seed_spacing :
  assert property (disable iff (!rst_n) s_seed_valid |=> !s_seed_valid [* SPACING - 1]);

  // Results held between events. The sums are data registers, so a copy
  // that falls in a reset cycle still loads them, and the cycle after a reset
  // is not compared with it.
  a_sum_steady :
  assert property (disable iff (!rst_n) !m_sum_valid && $past(rst_n) |-> $stable(
      m_sum_pt
  ) && $stable(
      m_sum_eta
  ) && $stable(
      m_sum_phi
  ) && $stable(
      m_sum_count
  ) && $stable(
      m_sum_found
  ));

  a_count_total :
  assert property (disable iff (!rst_n) m_sum_valid |-> total_count <= N_CAND && !count_over);

  a_count_of_null :
  assert property (disable iff (!rst_n) m_sum_valid |-> !lost_count);

  // A joined candidate names a found seed
  for (genvar p = 0; p < N_STREAMS; p++) begin : g_lane
    wire [INDEX_W-1:0] index = s_feed_index[p*INDEX_W+:INDEX_W];

    a_join_found :
    assert property (disable iff (!rst_n) s_feed_valid && s_feed_joined[p] |-> found[index]);
  end

  // Cover points
  wire [INDEX_W-1:0] index0 = s_feed_index[INDEX_W-1:0];
  wire one_jet_row = (s_feed_index == {N_STREAMS{index0}});

  c_jet_sum_all_lanes_one_jet :
  cover property (disable iff (!rst_n) s_feed_valid && (&s_feed_joined) && one_jet_row);

  c_jet_sum_every_candidate :
  cover property (disable iff (!rst_n) m_sum_valid && full_jet);

  c_jet_sum_pt_clamp :
  cover property (disable iff (!rst_n) m_sum_valid && clamp_seen);

endmodule

bind brm_jet_sum brm_jet_sum_chk #(
    .N_STREAMS(N_STREAMS),
    .N_BEATS  (N_BEATS),
    .N_JETS   (N_JETS)
) u_jet_sum_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_seed_valid(s_seed_valid),
    .s_seed_found(s_seed_found),
    .s_feed_valid(s_feed_valid),
    .s_feed_joined(s_feed_joined),
    .s_feed_index(s_feed_index),
    .m_sum_valid(m_sum_valid),
    .m_sum_pt(m_sum_pt),
    .m_sum_eta(m_sum_eta),
    .m_sum_phi(m_sum_phi),
    .m_sum_count(m_sum_count),
    .m_sum_found(m_sum_found)
);
`default_nettype wire
