// Bound checker for brm_spy
module brm_spy_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       accept,
    input logic [2:0] state_reg,
    input logic [6:0] age_reg,
    input logic [7:0] left_reg,
    input logic       play_start,
    input logic       replacing,
    input logic       capture_write,
    input logic       zero_write,
    input logic       play_read,
    input logic       acc_read,
    input logic       acc_write,
    input logic [1:0] acc_reg,
    input logic       ram_we,
    input logic [5:0] ram_ce,
    input logic       stop,
    input logic       s_reg_wr,
    input logic       s_reg_rd,
    input logic       out_start,
    input logic [2:0] push_ptr_reg,
    input logic [2:0] pop_ptr_reg
);

  localparam logic [2:0] Idle = 3'd0;
  localparam logic [2:0] CapArmed = 3'd1;
  localparam logic [2:0] Capture = 3'd2;
  localparam logic [2:0] CapFill = 3'd3;
  localparam logic [2:0] PlayPrep = 3'd4;
  localparam logic [2:0] PlayArmed = 3'd5;
  localparam logic [2:0] Play = 3'd6;
  localparam logic [2:0] Clear = 3'd7;
  localparam int LastRow = 59;
  localparam int MaxInFlight = 5;
  localparam int PrepCycles = 8;

  logic [2:0] in_flight;
  assign in_flight = push_ptr_reg - pop_ptr_reg;

  // A chip drives the instance reset from a flop, which can be high at the
  // first edge. We judge nothing until a reset has been seen, because the
  // state is random until then.
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  // One user of the single port per cycle
  a_one_port_user :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {capture_write, zero_write, play_read, acc_read, acc_write}
  ))
  else $error("two users of the spy memory port in one cycle");

  a_no_read_with_write :
  assert property (@(posedge clk) disable iff (!checking) ram_we |-> !(play_read || acc_read))
  else $error("read and write of the spy memory in one cycle");

  a_enable_with_write :
  assert property (@(posedge clk) disable iff (!checking) ram_we |-> ram_ce != 6'd0)
  else $error("write strobe without a macro enable");

  // Memory window only while idle, one access at a time
  a_window_idle :
  assert property (@(posedge clk) disable iff (!checking) acc_reg inside {2'd1, 2'd2} |-> state_reg == Idle)
  else $error("memory window access while the spy is not idle");

  a_play_answer :
  assert property (@(posedge clk) disable iff (!checking) (acc_reg == 2'd3) == (state_reg == PlayPrep))
  else $error("PLAY answer not held through the preparation");

  a_one_access :
  assert property (@(posedge clk) disable iff (!checking) (s_reg_wr || s_reg_rd) |-> acc_reg == 2'd0)
  else $error("register access while an earlier one is unanswered");

  // State transitions
  a_from_idle :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == Idle |=> state_reg inside {Idle, CapArmed, PlayPrep, Clear})
  else $error("illegal transition out of idle");

  a_from_cap_armed :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == CapArmed |=> state_reg inside {CapArmed, Capture, Idle})
  else $error("illegal transition out of capture armed");

  a_capture_start :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == CapArmed && accept |=> state_reg == Capture)
  else $error("armed capture missed an event start");

  a_capture_end :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == Capture |=> (state_reg == Capture) == ($past(
      age_reg
  ) != LastRow))
  else $error("capture window does not end at row %0d", LastRow);

  a_from_fill :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == CapFill |=> state_reg inside {CapFill, Idle})
  else $error("illegal transition out of capture fill");

  a_from_prep :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == PlayPrep |=> state_reg inside {PlayPrep, PlayArmed})
  else $error("illegal transition out of playback preparation");

  a_prep_length :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg != PlayPrep ##1 state_reg == PlayPrep |-> ##7 state_reg == PlayPrep ##1 state_reg == PlayArmed)
  else $error("playback preparation does not take %0d cycles", PrepCycles);

  a_from_play_armed :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == PlayArmed |=> state_reg inside {PlayArmed, Play, Idle})
  else $error("illegal transition out of playback armed");

  a_play_end :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == Play |=> (state_reg == Play) == ($past(
      age_reg
  ) != LastRow))
  else $error("playback window does not end at row %0d", LastRow);

  a_from_clear :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == Clear |=> state_reg inside {Clear, Idle})
  else $error("illegal transition out of clear");

  a_no_start_in_window :
  assert property (@(posedge clk) disable iff (!checking)
      accept |-> !(state_reg inside {Capture, Play}))
  else $error("event start inside a capture or playback window");

  a_replace_in_play :
  assert property (@(posedge clk) disable iff (!checking)
      replacing |-> (state_reg == Play) || (state_reg == PlayArmed && accept))
  else $error("live links replaced outside a playback");

  // Playback counter
  a_left_armed :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg inside {PlayPrep, PlayArmed} |-> left_reg != 8'd0)
  else $error("playback armed with no playback left");

  a_left_idle :
  assert property (@(posedge clk) disable iff (!checking)
      !(state_reg inside {PlayPrep, PlayArmed, Play}) |-> left_reg == 8'd0)
  else $error("playbacks left outside a playback");

  a_left_steps :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && left_reg != $past(
      left_reg
  ) |-> $past(
      state_reg
  ) == Idle || left_reg == 8'd0 || ($past(
      play_start
  ) && left_reg == $past(
      left_reg
  ) - 8'd1))
  else $error("playback counter moved by %0d", left_reg - $past(left_reg));

  a_left_counts_starts :
  assert property (@(posedge clk) disable iff (!checking) play_start && !stop |=> left_reg == $past(
      left_reg
  ) - 8'd1)
  else $error("played event not counted");

  // Played flags in flight
  a_flags_bounded :
  assert property (@(posedge clk) disable iff (!checking) in_flight <= MaxInFlight)
  else $error("%0d played flags in flight", in_flight);

  a_flag_for_output :
  assert property (@(posedge clk) disable iff (!checking) out_start |-> in_flight != 3'd0)
  else $error("output start with no event in flight");

endmodule

bind brm_spy brm_spy_chk u_spy_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .accept       (accept),
    .state_reg    (state_reg),
    .age_reg      (age_reg),
    .left_reg     (left_reg),
    .play_start   (play_start),
    .replacing    (replacing),
    .capture_write(capture_write),
    .zero_write   (zero_write),
    .play_read    (play_read),
    .acc_read     (acc_read),
    .acc_write    (acc_write),
    .acc_reg      (acc_reg),
    .ram_we       (ram_we),
    .ram_ce       (ram_ce),
    .stop         (stop),
    .s_reg_wr     (s_reg_wr),
    .s_reg_rd     (s_reg_rd),
    .out_start    (out_start),
    .push_ptr_reg (push_ptr_reg),
    .pop_ptr_reg  (pop_ptr_reg)
);
