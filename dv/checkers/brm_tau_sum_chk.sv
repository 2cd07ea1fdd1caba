`default_nettype none
`include "brm_defs.vh"

// Bound checker for brm_tau_sum
module brm_tau_sum_chk #(
    parameter int N_CAND = 288,
    parameter int N_TAUS = 8
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                s_mask_valid,
    input wire                                s_mask_half,
    input wire [         `BRM_TAU_STEP_W-1:0] s_mask_step,
    input wire                                s_done,
    input wire                                m_rec_valid,
    input wire [                  N_TAUS-1:0] m_rec_found,
    input wire [       N_TAUS*`BRM_ETA_W-1:0] m_rec_eta,
    input wire [       N_TAUS*`BRM_PHI_W-1:0] m_rec_phi,
    input wire [   N_TAUS*`BRM_TAU_SUM_W-1:0] m_rec_pt,
    input wire [   N_TAUS*`BRM_TAU_SUM_W-1:0] m_rec_iso,
    input wire [ N_TAUS*`BRM_TAU_COUNT_W-1:0] m_rec_prongs,
    input wire [ N_TAUS*`BRM_TAU_COUNT_W-1:0] m_rec_strips,
    input wire [N_TAUS*`BRM_TAU_CHARGE_W-1:0] m_rec_charge,
    input wire [               `BRM_ID_W-1:0] m_rec_id,
    input wire [        `BRM_JET_FLAGS_W-1:0] m_rec_flags,
    input wire [      `BRM_TAU_ISO_REL_W-1:0] m_rec_iso_rel,
    input wire                                m_rec_overflow,
    input wire                                record_write
);

  localparam int REC_DELAY = `BRM_TAU_T_RECORD - 99;
  localparam int SPACING = `BRM_EVENT_PERIOD;
  localparam int COUNT_W = `BRM_TAU_COUNT_W;
  localparam int CHARGE_W = `BRM_TAU_CHARGE_W;
  localparam int SUM_W = `BRM_TAU_SUM_W;
  localparam int PT_CLAMP = 1 << (`BRM_TAU_PT_W + `BRM_TAU_PT_SHIFT);
  localparam int ISO_CLAMP = 1 << (`BRM_TAU_ISO_W + `BRM_TAU_PT_SHIFT);
  localparam int LAST_STEP = N_TAUS - 1;

  default clocking cb @(posedge clk);
  endclocking

  // Cycles since the last s_done, held at the top
  int done_age;
  always @(posedge clk) begin
    if (!rst_n) done_age <= REC_DELAY + 2;
    else if (s_done) done_age <= 1;
    else if (done_age <= REC_DELAY + 1) done_age <= done_age + 1;
  end

  // Second-half beats and record writes, counted so that a write can be
  // traced to the beat that made it. The pipeline keeps beat order, so the
  // n-th write belongs to the n-th second-half beat.
  longint beats;
  longint writes;
  longint beats_at_done;
  always @(posedge clk) begin
    if (!rst_n) begin
      beats <= 0;
      writes <= 0;
      beats_at_done <= 0;
    end else begin
      if (s_mask_valid && s_mask_half) beats <= beats + 1;
      if (record_write) writes <= writes + 1;
      if (s_done) beats_at_done <= beats;
    end
  end

  bit count_over;
  bit clamp_pt;
  bit clamp_iso;
  bit many_prongs;
  bit charge_wide;
  always_comb begin
    count_over = 1'b0;
    clamp_pt = 1'b0;
    clamp_iso = 1'b0;
    many_prongs = 1'b0;
    charge_wide = 1'b0;
    for (int k = 0; k < N_TAUS; k++) begin
      automatic int n = int'(m_rec_prongs[k*COUNT_W+:COUNT_W]);
      automatic int m = int'(m_rec_strips[k*COUNT_W+:COUNT_W]);
      automatic int q = int'($signed(m_rec_charge[k*CHARGE_W+:CHARGE_W]));
      count_over |= n > N_CAND || m > N_CAND;
      count_over |= q > n || q < -n;
      clamp_pt |= int'(m_rec_pt[k*SUM_W+:SUM_W]) >= PT_CLAMP;
      clamp_iso |= int'(m_rec_iso[k*SUM_W+:SUM_W]) >= ISO_CLAMP;
      many_prongs |= n > 15;
      charge_wide |= q > 7 || q < -8;
    end
  end

  // Mask beats come in pairs, half 0 then half 1 of one step
  a_mask_pair :
  assert property (disable iff (!rst_n)
    s_mask_valid && !s_mask_half |=> s_mask_valid && s_mask_half && $stable(
      s_mask_step
  ));

  a_mask_second :
  assert property (disable iff (!rst_n) s_mask_valid && s_mask_half |-> $past(
      s_mask_valid
  ) && !$past(
      s_mask_half
  ));

  a_mask_step :
  assert property (disable iff (!rst_n) s_mask_valid |-> int'(s_mask_step) <= LAST_STEP);

  a_done_spacing :
  assert property (disable iff (!rst_n) s_done |=> !s_done [* SPACING - 1]);

  // Hand-off at the fixed cycle
  a_rec_time :
  assert property (disable iff (!rst_n) s_done |-> ##REC_DELAY m_rec_valid);

  a_rec_origin :
  assert property (disable iff (!rst_n) m_rec_valid |-> done_age == REC_DELAY);

  // Nothing of a later event reaches the records from s_done until the cycle
  // after the hand-off
  a_rec_no_later_write :
  assert property (disable iff (!rst_n)
    record_write && done_age <= REC_DELAY + 1 |-> writes < beats_at_done);

  a_rec_written :
  assert property (disable iff (!rst_n) m_rec_valid |-> writes == beats_at_done);

  a_rec_steady :
  assert property (disable iff (!rst_n) m_rec_valid |=> $stable(
      m_rec_found
  ) && $stable(
      m_rec_eta
  ) && $stable(
      m_rec_phi
  ) && $stable(
      m_rec_pt
  ) && $stable(
      m_rec_iso
  ) && $stable(
      m_rec_prongs
  ) && $stable(
      m_rec_strips
  ) && $stable(
      m_rec_charge
  ) && $stable(
      m_rec_id
  ) && $stable(
      m_rec_flags
  ) && $stable(
      m_rec_iso_rel
  ) && $stable(
      m_rec_overflow
  ));

  a_rec_counts :
  assert property (disable iff (!rst_n) m_rec_valid |-> !count_over);

  // Cover points
  c_tau_sum_pt_clamp :
  cover property (disable iff (!rst_n) m_rec_valid && clamp_pt);

  c_tau_sum_iso_clamp :
  cover property (disable iff (!rst_n) m_rec_valid && clamp_iso);

  c_tau_sum_many_prongs :
  cover property (disable iff (!rst_n) m_rec_valid && many_prongs);

  c_tau_sum_charge_clamp :
  cover property (disable iff (!rst_n) m_rec_valid && charge_wide);

endmodule

bind brm_tau_sum brm_tau_sum_chk #(
    .N_CAND(N_CAND),
    .N_TAUS(N_TAUS)
) u_tau_sum_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_mask_valid(s_mask_valid),
    .s_mask_half(s_mask_half),
    .s_mask_step(s_mask_step),
    .s_done(s_done),
    .m_rec_valid(m_rec_valid),
    .m_rec_found(m_rec_found),
    .m_rec_eta(m_rec_eta),
    .m_rec_phi(m_rec_phi),
    .m_rec_pt(m_rec_pt),
    .m_rec_iso(m_rec_iso),
    .m_rec_prongs(m_rec_prongs),
    .m_rec_strips(m_rec_strips),
    .m_rec_charge(m_rec_charge),
    .m_rec_id(m_rec_id),
    .m_rec_flags(m_rec_flags),
    .m_rec_iso_rel(m_rec_iso_rel),
    .m_rec_overflow(m_rec_overflow),
    .record_write(record_write)
);
`default_nettype wire
