`default_nettype none
`include "brm_defs.vh"

// Bound checker for brm_jet_out
module brm_jet_out_chk #(
    parameter int N_JETS = 16
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_sum_valid,
    input wire [           N_JETS-1:0] s_sum_found,
    input wire [N_JETS*`BRM_PHI_W-1:0] s_sum_seed_phi,
    input wire [      `BRM_DATA_W-1:0] m_axis_jet_tdata,
    input wire                         m_axis_jet_tvalid,
    input wire                         m_axis_jet_tlast,
    input wire [     `BRM_TUSER_W-1:0] m_axis_jet_tuser,
    input wire                         ev_jet_overflow
);

  localparam int PHI_W = `BRM_PHI_W;
  localparam int FIRST_BEAT = 16;
  localparam int OVERFLOW_BIT = `BRM_ID_W + `BRM_FLAG_JET_OVERFLOW;
  localparam int N_CAND = `BRM_JET_N_CAND;

  default clocking cb @(posedge clk);
  endclocking

  wire valid = m_axis_jet_tvalid;
  wire last = m_axis_jet_tlast;
  wire [63:0] word = m_axis_jet_tdata;
  wire [47:0] user = m_axis_jet_tuser;

  // Own copy of the event's found bits and seed phi, and the beat number
  logic [N_JETS-1:0] found;
  logic [N_JETS*PHI_W-1:0] seed_phi_all;
  int beat;
  always @(posedge clk) begin
    if (s_sum_valid) begin
      found <= s_sum_found;
      seed_phi_all <= s_sum_seed_phi;
    end
  end
  always @(posedge clk) begin
    if (!rst_n) beat <= 0;
    else if (valid) beat <= last ? 0 : beat + 1;
  end

  // Cycles since the last sums, held at the top
  int sum_age;
  always @(posedge clk) begin
    if (!rst_n) sum_age <= FIRST_BEAT + 1;
    else if (s_sum_valid) sum_age <= 1;
    else if (sum_age <= FIRST_BEAT) sum_age <= sum_age + 1;
  end

  wire [3:0] jet = beat[3:0];
  wire beat_found = found[jet];
  wire signed [PHI_W-1:0] seed_phi = seed_phi_all[jet*PHI_W+:PHI_W];
  wire signed [PHI_W-1:0] jet_phi = word[`BRM_JET_WPHI];
  wire [`BRM_JET_COUNT_W-1:0] count = word[`BRM_JET_WCOUNT];

  a_reset_quiet :
  assert property (!rst_n |=> !valid);

  // Beats of an event
  a_beats :
  assert property (disable iff (!rst_n)
    s_sum_valid |-> ##FIRST_BEAT (valid && !last) [* N_JETS - 1] ##1 (valid && last) ##1 !valid);

  a_beat_origin :
  assert property (disable iff (!rst_n) valid && !$past(valid) |-> sum_age == FIRST_BEAT);

  a_idle_zero :
  assert property (disable iff (!rst_n)
    !valid |-> word == '0 && user == '0 && !last && !ev_jet_overflow);

  // Words and TUSER
  a_null_word :
  assert property (disable iff (!rst_n) valid && !beat_found |-> word == '0);

  a_found_word :
  assert property (disable iff (!rst_n)
    valid && beat_found |-> count != '0 && int'(count) <= N_CAND && word[63:48] == '0);

  a_phi_range :
  assert property (disable iff (!rst_n) valid |-> jet_phi >= -720 && jet_phi <= 719);

  a_user_steady :
  assert property (disable iff (!rst_n) valid && $past(valid) && !$past(last) |-> $stable(user));

  a_user_spare :
  assert property (disable iff (!rst_n) valid |-> user[47:43] == '0);

  a_overflow_beat :
  assert property (disable iff (!rst_n)
    ev_jet_overflow |-> valid && beat == 0 && user[OVERFLOW_BIT]);

  a_overflow_pulse :
  assert property (disable iff (!rst_n)
    valid && beat == 0 && user[OVERFLOW_BIT] |-> ev_jet_overflow);

  // Cover points
  c_jet_out_saturated :
  cover property (disable iff (!rst_n) valid && word[`BRM_JET_WSAT]);

  c_jet_out_axis_phi_wrap :
  cover property (disable iff (!rst_n)
    valid && beat_found && ((seed_phi >= 360 && jet_phi < -360) || (seed_phi < -360 && jet_phi >= 360)));

  c_jet_out_every_candidate :
  cover property (disable iff (!rst_n) valid && int'(count) == N_CAND);

  c_jet_out_reset_in_beats :
  cover property (!rst_n && valid);

  c_jet_out_overflow :
  cover property (disable iff (!rst_n) ev_jet_overflow);

endmodule

bind brm_jet_out brm_jet_out_chk #(
    .N_JETS(N_JETS)
) u_jet_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_sum_valid(s_sum_valid),
    .s_sum_found(s_sum_found),
    .s_sum_seed_phi(s_sum_seed_phi),
    .m_axis_jet_tdata(m_axis_jet_tdata),
    .m_axis_jet_tvalid(m_axis_jet_tvalid),
    .m_axis_jet_tlast(m_axis_jet_tlast),
    .m_axis_jet_tuser(m_axis_jet_tuser),
    .ev_jet_overflow(ev_jet_overflow)
);
`default_nettype wire
