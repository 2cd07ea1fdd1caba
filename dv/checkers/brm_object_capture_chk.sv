`default_nettype none
`include "brm_defs.vh"

// Bound checker for brm_object_capture
module brm_object_capture_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       beat_valid,
    input wire       event_start,
    input wire       next_bank,
    input wire [7:0] bank_state,
    input wire       s_join_valid,
    input wire       s_feed_start,
    input wire       feed_bank,
    input wire       m_feed_valid,
    input wire       m_cone_start,
    input wire       beat_parity,
    input wire       beat_error,
    input wire [1:0] bank_error
);

  localparam int IDLE = 0;
  localparam int CAPTURE = 1;
  localparam int CONE = 2;
  localparam int SUM = 3;
  localparam int N_BEATS = `BRM_JET_BEATS;
  localparam int PAUSE = 200;
  localparam int RELOCK_GAP = `BRM_EVENT_PERIOD + 1;

  default clocking cb @(posedge clk);
  endclocking

  wire [3:0] state0 = bank_state[3:0];
  wire [3:0] state1 = bank_state[7:4];
  wire take0 = event_start & ~next_bank;
  wire take1 = event_start & next_bank;
  wire capturing = state0[CAPTURE] | state1[CAPTURE];
  wire [3:0] feed_state = feed_bank ? state1 : state0;
  wire capture_error = state0[CAPTURE] ? bank_error[0] : bank_error[1];

  // Cycles since the last event start, held at the top
  logic [7:0] since_event_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) since_event_reg <= '1;
    else if (event_start) since_event_reg <= 8'd1;
    else if (since_event_reg != '1) since_event_reg <= since_event_reg + 1'b1;
  end

  // Bank states
  a_state0_onehot :
  assert property (disable iff (!rst_n) $onehot(state0));

  a_state1_onehot :
  assert property (disable iff (!rst_n) $onehot(state1));

  a_one_cone_bank :
  assert property (disable iff (!rst_n) !(state0[CONE] && state1[CONE]));

  // Captures
  a_no_capture_into_cone0 :
  assert property (disable iff (!rst_n) take0 |-> !state0[CONE]);

  a_no_capture_into_cone1 :
  assert property (disable iff (!rst_n) take1 |-> !state1[CONE]);

  // A bank is taken again only once its feed has started
  a_capture_after_feed0 :
  assert property (disable iff (!rst_n) take0 |-> state0[IDLE] || state0[SUM]);

  a_capture_after_feed1 :
  assert property (disable iff (!rst_n) take1 |-> state1[IDLE] || state1[SUM]);

  // The shared shift needs the 48 beats back to back
  a_capture_beats :
  assert property (disable iff (!rst_n) capturing |-> beat_valid && !event_start);

  a_cone_start :
  assert property (disable iff (!rst_n) m_cone_start |-> state0[CONE] || state1[CONE]);

  // Joins and feed
  a_join_in_cone :
  assert property (disable iff (!rst_n) s_join_valid |-> state0[CONE] || state1[CONE]);

  a_feed_from_cone :
  assert property (disable iff (!rst_n) s_feed_start |-> feed_state[CONE]);

  a_feed_length :
  assert property (disable iff (!rst_n) m_feed_valid && !$past(
      m_feed_valid
  ) |-> m_feed_valid [* N_BEATS] ##1 !m_feed_valid);

  // Cover points
  c_object_capture_while_feeding0 :
  cover property (disable iff (!rst_n) state0[CAPTURE] && m_feed_valid && !feed_bank);

  c_object_capture_while_feeding1 :
  cover property (disable iff (!rst_n) state1[CAPTURE] && m_feed_valid && feed_bank);

  c_jet_take_in_sum :
  cover property (disable iff (!rst_n) (take0 && state0[SUM]) || (take1 && state1[SUM]));

  c_jet_event_after_pause :
  cover property (disable iff (!rst_n) (!beat_valid && state0[IDLE] && state1[IDLE]) [* PAUSE]
      ##1 event_start);

  c_object_capture_parity1 :
  cover property (disable iff (!rst_n) event_start && beat_parity);

  c_object_capture_late_error :
  cover property (disable iff (!rst_n) capturing && beat_valid && beat_error && !capture_error);

  c_object_capture_relock_gap :
  cover property (disable iff (!rst_n) event_start && int'(since_event_reg) == RELOCK_GAP);

  // Reset cover points sample the cycle in which rst_n is low
  c_object_capture_reset_in_capture :
  cover property (!rst_n && capturing);

endmodule

bind brm_object_capture brm_object_capture_chk u_object_capture_chk (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid(beat_valid),
    .event_start(event_start),
    .next_bank(next_bank_reg),
    .bank_state(bank_state),
    .s_join_valid(s_join_valid),
    .s_feed_start(s_feed_start),
    .feed_bank(feed_bank_reg),
    .m_feed_valid(m_feed_valid),
    .m_cone_start(m_cone_start),
    .beat_parity(s_cand_tuser[PARITY_BIT]),
    .beat_error(beat_flags[`BRM_FLAG_ERROR]),
    .bank_error({bank_flags[FLAGS_W+`BRM_FLAG_ERROR], bank_flags[`BRM_FLAG_ERROR]})
);
`default_nettype wire
