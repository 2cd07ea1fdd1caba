`default_nettype none
`include "brm_defs.vh"

// Bound checker for brm_tau_out
module brm_tau_out_chk #(
    parameter int N_TAUS = 8
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                s_rec_valid,
    input wire [                  N_TAUS-1:0] s_rec_found,
    input wire [   N_TAUS*`BRM_TAU_SUM_W-1:0] s_rec_pt,
    input wire [   N_TAUS*`BRM_TAU_SUM_W-1:0] s_rec_iso,
    input wire [ N_TAUS*`BRM_TAU_COUNT_W-1:0] s_rec_prongs,
    input wire [N_TAUS*`BRM_TAU_CHARGE_W-1:0] s_rec_charge,
    input wire [      `BRM_TAU_ISO_REL_W-1:0] s_rec_iso_rel,
    input wire [             `BRM_DATA_W-1:0] m_axis_tau_tdata,
    input wire                                m_axis_tau_tvalid,
    input wire                                m_axis_tau_tlast,
    input wire [            `BRM_TUSER_W-1:0] m_axis_tau_tuser,
    input wire                                ev_tau_overflow
);

  localparam int FIRST_BEAT = `BRM_TAU_T_OUT_FIRST - `BRM_TAU_T_RECORD;
  localparam int SPACING = `BRM_EVENT_PERIOD;
  localparam int SUM_W = `BRM_TAU_SUM_W;
  localparam int COUNT_W = `BRM_TAU_COUNT_W;
  localparam int CHARGE_W = `BRM_TAU_CHARGE_W;
  localparam int ERROR_BIT = `BRM_ID_W + `BRM_FLAG_ERROR;
  localparam int OVERFLOW_BIT = `BRM_ID_W + `BRM_FLAG_TAU_OVERFLOW;
  localparam longint WIDE_PT = longint'(1) << 21;

  default clocking cb @(posedge clk);
  endclocking

  wire valid = m_axis_tau_tvalid;
  wire last = m_axis_tau_tlast;
  wire [63:0] word = m_axis_tau_tdata;
  wire [47:0] user = m_axis_tau_tuser;

  // Own copy of the records that the checks need, and the beat number
  logic [N_TAUS-1:0] found_all;
  logic [N_TAUS*SUM_W-1:0] pt_all;
  logic [N_TAUS*SUM_W-1:0] iso_all;
  logic [N_TAUS*COUNT_W-1:0] prongs_all;
  logic [N_TAUS*CHARGE_W-1:0] charge_all;
  logic [7:0] iso_rel;
  int beat;
  always @(posedge clk) begin
    if (s_rec_valid) begin
      found_all <= s_rec_found;
      pt_all <= s_rec_pt;
      iso_all <= s_rec_iso;
      prongs_all <= s_rec_prongs;
      charge_all <= s_rec_charge;
      iso_rel <= s_rec_iso_rel;
    end
  end
  always @(posedge clk) begin
    if (!rst_n) beat <= 0;
    else if (valid) beat <= last ? 0 : beat + 1;
  end

  // Cycles since the last copy, held at the top
  int rec_age;
  always @(posedge clk) begin
    if (!rst_n) rec_age <= FIRST_BEAT + 1;
    else if (s_rec_valid) rec_age <= 1;
    else if (rec_age <= FIRST_BEAT) rec_age <= rec_age + 1;
  end

  wire [2:0] tau = beat[2:0];
  wire beat_found = found_all[tau];
  wire [SUM_W-1:0] pt = pt_all[tau*SUM_W+:SUM_W];
  wire [SUM_W-1:0] iso = iso_all[tau*SUM_W+:SUM_W];
  wire [COUNT_W-1:0] prongs = prongs_all[tau*COUNT_W+:COUNT_W];
  wire signed [CHARGE_W-1:0] charge = charge_all[tau*CHARGE_W+:CHARGE_W];
  wire flagged = user[ERROR_BIT];
  wire live = valid && beat_found && !flagged;
  wire exact_isolated = (longint'(iso) * 256) <= (longint'(pt) * longint'(iso_rel));
  wire [2:0] mode = word[`BRM_TAU_WMODE];

  a_reset_quiet :
  assert property (!rst_n |=> !valid);

  a_rec_spacing :
  assert property (disable iff (!rst_n) s_rec_valid |=> !s_rec_valid [* SPACING - 1]);

  // Beats of an event
  a_beats :
  assert property (disable iff (!rst_n)
    s_rec_valid |-> ##FIRST_BEAT (valid && !last) [* N_TAUS - 1] ##1 (valid && last) ##1 !valid);

  a_beat_origin :
  assert property (disable iff (!rst_n) valid && !$past(valid) |-> rec_age == FIRST_BEAT);

  a_idle_zero :
  assert property (disable iff (!rst_n)
    !valid |-> word == '0 && user == '0 && !last && !ev_tau_overflow);

  // Words and TUSER
  a_null_word :
  assert property (disable iff (!rst_n) valid && !beat_found |-> word == '0);

  a_flagged_null :
  assert property (disable iff (!rst_n) valid && flagged |-> word == '0 && !user[OVERFLOW_BIT]);

  a_found_word :
  assert property (disable iff (!rst_n) live && prongs != '0 |-> word[`BRM_TAU_WPRONGS] != '0);

  a_isolated_exact :
  assert property (disable iff (!rst_n) live |-> word[`BRM_TAU_WISOLATED] == exact_isolated);

  a_user_steady :
  assert property (disable iff (!rst_n) valid && $past(valid) && !$past(last) |-> $stable(user));

  a_user_spare :
  assert property (disable iff (!rst_n) valid |-> user[47:43] == '0);

  a_overflow_beat :
  assert property (disable iff (!rst_n)
    ev_tau_overflow |-> valid && beat == 0 && user[OVERFLOW_BIT]);

  a_overflow_pulse :
  assert property (disable iff (!rst_n)
    valid && beat == 0 && user[OVERFLOW_BIT] |-> ev_tau_overflow);

  // Cover points
  c_tau_out_pt_clamp :
  cover property (disable iff (!rst_n) live && word[`BRM_TAU_WSAT]);

  c_tau_out_iso_clamp :
  cover property (disable iff (!rst_n) live && (&word[`BRM_TAU_WISO]));

  c_tau_out_isolated :
  cover property (disable iff (!rst_n) live && word[`BRM_TAU_WISOLATED]);

  c_tau_out_not_isolated :
  cover property (disable iff (!rst_n) live && !word[`BRM_TAU_WISOLATED]);

  c_tau_out_reset_in_beats :
  cover property (m_axis_tau_tvalid && !rst_n);

  c_tau_out_isolated_wide_pt :
  cover property (disable iff (!rst_n) live && word[`BRM_TAU_WISOLATED] && longint'(pt) >= WIDE_PT);

  c_tau_out_mode_other :
  cover property (disable iff (!rst_n) live && mode == `BRM_TAU_MODE_OTHER);

  c_tau_out_mode_one :
  cover property (disable iff (!rst_n) live && mode == `BRM_TAU_MODE_ONE);

  c_tau_out_mode_one_pi0 :
  cover property (disable iff (!rst_n) live && mode == `BRM_TAU_MODE_ONE_PI0);

  c_tau_out_mode_two :
  cover property (disable iff (!rst_n) live && mode == `BRM_TAU_MODE_TWO);

  c_tau_out_mode_three :
  cover property (disable iff (!rst_n) live && mode == `BRM_TAU_MODE_THREE);

  c_tau_out_mode_three_pi0 :
  cover property (disable iff (!rst_n) live && mode == `BRM_TAU_MODE_THREE_PI0);

  c_tau_out_many_prongs :
  cover property (disable iff (!rst_n) live && int'(prongs) > 15);

  c_tau_out_charge_high :
  cover property (disable iff (!rst_n) live && charge > 7);

  c_tau_out_charge_low :
  cover property (disable iff (!rst_n) live && charge < -8);

  c_tau_out_flagged :
  cover property (disable iff (!rst_n) valid && flagged && beat == 0);

  c_tau_out_overflow :
  cover property (disable iff (!rst_n) ev_tau_overflow);

endmodule

bind brm_tau_out brm_tau_out_chk #(
    .N_TAUS(N_TAUS)
) u_tau_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_rec_valid(s_rec_valid),
    .s_rec_found(s_rec_found),
    .s_rec_pt(s_rec_pt),
    .s_rec_iso(s_rec_iso),
    .s_rec_prongs(s_rec_prongs),
    .s_rec_charge(s_rec_charge),
    .s_rec_iso_rel(s_rec_iso_rel),
    .m_axis_tau_tdata(m_axis_tau_tdata),
    .m_axis_tau_tvalid(m_axis_tau_tvalid),
    .m_axis_tau_tlast(m_axis_tau_tlast),
    .m_axis_tau_tuser(m_axis_tau_tuser),
    .ev_tau_overflow(ev_tau_overflow)
);
`default_nettype wire
