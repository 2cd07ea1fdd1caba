`default_nettype none
// Bound checker for brm_spy
module brm_spy_chk #(
    parameter int Macros   = 6,
    parameter int RowWords = 48,
    parameter int NLinks   = 21
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     accept,
    input logic [              2:0] s_evt_offset,
    input logic [              2:0] s_evt_advance,
    input logic [(NLinks-1)*64-1:0] s_axis_obj_tdata,
    input logic [       NLinks-2:0] s_axis_obj_tvalid,
    input logic [       NLinks-2:0] s_axis_obj_tlast,
    input logic [             63:0] s_axis_vtx_tdata,
    input logic                     s_axis_vtx_tvalid,
    input logic                     s_axis_vtx_tlast,
    input logic [(NLinks-1)*64-1:0] m_axis_obj_tdata,
    input logic [       NLinks-2:0] m_axis_obj_tvalid,
    input logic [       NLinks-2:0] m_axis_obj_tlast,
    input logic [             63:0] m_axis_vtx_tdata,
    input logic                     m_axis_vtx_tvalid,
    input logic                     m_axis_vtx_tlast,
    input logic [              2:0] state_reg,
    input logic [              6:0] age_reg,
    input logic [              7:0] left_reg,
    input logic                     play_start,
    input logic                     replacing,
    input logic                     capture_write,
    input logic                     zero_write,
    input logic                     play_read,
    input logic                     acc_read,
    input logic                     acc_write,
    input logic [              1:0] acc_reg,
    input logic                     ram_we,
    input logic [       Macros-1:0] ram_ce,
    input logic [              5:0] ram_addr,
    input logic                     s_evt_valid,
    input logic [             11:0] s_reg_addr,
    input logic [             31:0] s_reg_wdata,
    input logic [              3:0] s_reg_strb,
    input logic                     m_reg_ready,
    input logic                     m_reg_error,
    input logic                     stop,
    input logic                     s_reg_wr,
    input logic                     s_reg_rd,
    input logic                     out_start,
    input logic [              2:0] push_ptr_reg,
    input logic [              2:0] pop_ptr_reg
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
  localparam int Period = 60;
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

  // Start rule of the sequencer, kept from the ports: age of the newest
  // accepted T0 plus the advance at least 60 plus the offset
  int   start_age_reg;
  logic start_rule;
  logic cut_capture;
  logic cut_play;
  logic live_links;
  logic live_after_cut_reg;
  logic left_kept_reg;

  assign start_rule = s_evt_valid &&
      start_age_reg + int'(s_evt_advance) >= Period + int'(s_evt_offset);
  assign cut_capture = accept && state_reg == Capture;
  assign cut_play = accept && state_reg == Play;
  assign live_links = m_axis_obj_tdata == s_axis_obj_tdata &&
      m_axis_obj_tvalid == s_axis_obj_tvalid && m_axis_obj_tlast == s_axis_obj_tlast &&
      m_axis_vtx_tdata == s_axis_vtx_tdata && m_axis_vtx_tvalid == s_axis_vtx_tvalid &&
      m_axis_vtx_tlast == s_axis_vtx_tlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_age_reg      <= 1000;
      live_after_cut_reg <= 1'b0;
      left_kept_reg      <= 1'b0;
    end else begin
      if (start_rule) start_age_reg <= int'(s_evt_offset) + 1;
      else if (start_age_reg < 1000) start_age_reg <= start_age_reg + 1;
      live_after_cut_reg <= cut_play || (live_after_cut_reg && !accept);

      // A playback ended by a start keeps its count of events not played
      // until the next PLAY
      if (cut_play) left_kept_reg <= 1'b1;
      else if (state_reg == PlayPrep) left_kept_reg <= 1'b0;
    end
  end

  a_start_rule :
  assert property (@(posedge clk) disable iff (!checking) accept == start_rule)
  else
    $error(
        "start accepted %0b, rule %0b (age %0d, advance %0d, offset %0d)",
        accept,
        start_rule,
        start_age_reg,
        s_evt_advance,
        s_evt_offset
    );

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
  assert property (@(posedge clk) disable iff (!checking) ram_we |-> ram_ce != '0)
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

  // Memory window as the register bus shows it
  localparam logic [5:0] WordAddr = 6'd5;
  localparam logic [5:0] WordData = 6'd6;

  logic              ram_read;
  logic              ram_write;
  logic              data_access;
  logic              open_reg;
  logic              refused_reg;
  logic [       5:0] addr_row_reg;
  logic [       5:0] addr_word_reg;
  logic [       1:0] window_reg;
  logic              window_write_reg;
  logic [       5:0] window_row_reg;
  logic [       2:0] window_macro_reg;
  logic [Macros-1:0] window_ce;

  assign ram_read = (ram_ce != '0) && !ram_we;
  assign ram_write = (ram_ce != '0) && ram_we;
  assign data_access = (s_reg_wr || s_reg_rd) && (s_reg_addr[7:2] == WordData);
  assign window_ce = Macros'(1) << window_macro_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      refused_reg   <= 1'b0;
      addr_row_reg  <= '0;
      addr_word_reg <= '0;
      window_reg    <= '0;
    end else begin
      if (s_reg_wr || s_reg_rd) begin
        open_reg    <= 1'b1;
        refused_reg <= data_access && (state_reg != Idle);
      end else if (m_reg_ready) begin
        open_reg <= 1'b0;
      end
      if (s_reg_wr && s_reg_addr[7:2] == WordAddr) begin
        if (s_reg_strb[0]) addr_word_reg <= s_reg_wdata[5:0];
        if (s_reg_strb[1]) addr_row_reg <= s_reg_wdata[13:8];
      end
      if (data_access && state_reg == Idle && addr_word_reg < RowWords) begin
        window_reg       <= 2'd1;
        window_write_reg <= s_reg_wr;
        window_row_reg   <= addr_row_reg;
        window_macro_reg <= addr_word_reg[5:3];
      end else begin
        window_reg <= (window_reg == 2'd1) ? 2'd2 : 2'd0;
      end
    end
  end

  // Each owner uses the port one way only
  a_port_idle_read :
  assert property (@(posedge clk) disable iff (!checking) state_reg == Idle && ram_read |-> window_reg == 2'd1)
  else $error("memory read in idle outside a window access");

  a_port_idle_write :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == Idle && ram_write |-> window_reg == 2'd2 && window_write_reg)
  else $error("memory write in idle outside a window write-back");

  a_port_capture_armed :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == CapArmed |-> !ram_read && (!ram_write || s_evt_valid))
  else $error("memory used while a capture is armed");

  a_port_capture :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg inside {Capture, CapFill, Clear} |-> !ram_read)
  else $error("memory read during a capture or clear");

  a_port_play :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg inside {PlayPrep, Play} |-> !ram_write)
  else $error("memory write during a playback");

  a_port_play_armed :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == PlayArmed |-> !ram_write && (!ram_read || s_evt_valid))
  else $error("memory used while a playback is armed");

  // The window reads in the cycle after the strobe and writes back in the next
  a_window_read :
  assert property (@(posedge clk) disable iff (!checking) window_reg == 2'd1 |->
      state_reg == Idle && ram_read && ram_ce == window_ce && ram_addr == window_row_reg)
  else $error("window read missing or outside idle");

  a_window_write :
  assert property (@(posedge clk) disable iff (!checking) window_reg == 2'd2 && window_write_reg |->
      state_reg == Idle && ram_write && ram_ce == window_ce && ram_addr == window_row_reg)
  else $error("window write-back missing or outside idle");

  a_window_refused :
  assert property (@(posedge clk) disable iff (!checking) open_reg && refused_reg && m_reg_ready |-> m_reg_error)
  else $error("SPY_DATA access outside idle was not refused");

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
  ) != LastRow && !$past(
      accept
  )))
  else $error("capture window does not end at row %0d or at a start", LastRow);

  a_capture_cut :
  assert property (@(posedge clk) disable iff (!checking) cut_capture |=> state_reg == CapFill)
  else $error("capture ended by a start does not go on to clear its rows");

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
  ) != LastRow && !$past(
      accept
  )))
  else $error("playback window does not end at row %0d or at a start", LastRow);

  a_play_cut :
  assert property (@(posedge clk) disable iff (!checking) cut_play |=> state_reg == Idle)
  else $error("playback ended by a start does not leave the spy idle");

  a_play_cut_live :
  assert property (@(posedge clk) disable iff (!checking) cut_play |-> live_links && !replacing)
  else $error("live words replaced in the cycle of a start that ends a playback");

  a_play_cut_stays_live :
  assert property (@(posedge clk) disable iff (!checking)
      live_after_cut_reg && !accept |-> live_links && !replacing)
  else $error("live words replaced after a start that ended a playback");

  a_play_cut_left :
  assert property (@(posedge clk) disable iff (!checking) cut_play |=> left_reg == $past(left_reg))
  else $error("playback count changed by a start that ends a playback");

  a_from_clear :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg == Clear |=> state_reg inside {Clear, Idle})
  else $error("illegal transition out of clear");

  a_no_start_in_window :
  assert property (@(posedge clk) disable iff (!checking)
      accept && state_reg inside {Capture, Play} |-> s_evt_advance != 3'd0)
  else $error("event start without an advance inside a capture or playback window");

  a_replace_in_play :
  assert property (@(posedge clk) disable iff (!checking)
      replacing |-> (state_reg == Play && !accept) || (state_reg == PlayArmed && accept))
  else $error("live links replaced outside a playback");

  a_live_unless_replacing :
  assert property (@(posedge clk) disable iff (!checking) !replacing |-> live_links)
  else $error("receivers do not see the live links outside a playback");

  // Playback counter
  a_left_armed :
  assert property (@(posedge clk) disable iff (!checking)
      state_reg inside {PlayPrep, PlayArmed} |-> left_reg != 8'd0)
  else $error("playback armed with no playback left");

  a_left_idle :
  assert property (@(posedge clk) disable iff (!checking)
      !(state_reg inside {PlayPrep, PlayArmed, Play}) && !left_kept_reg |-> left_reg == 8'd0)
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

  // Cover points
  c_spy_capture_late :
  cover property (@(posedge clk) disable iff (!checking) state_reg == CapFill ##1 state_reg == Idle);

  c_spy_play_late_start :
  cover property (@(posedge clk) disable iff (!checking) play_start && s_evt_offset == 3'd7);

  c_spy_play_rearmed :
  cover property (@(posedge clk) disable iff (!checking) state_reg == Play ##1 state_reg == PlayArmed);

  c_spy_stop_armed :
  cover property (@(posedge clk) disable iff (!checking)
      stop && !accept && state_reg inside {CapArmed, PlayArmed});

  c_spy_clear_done :
  cover property (@(posedge clk) disable iff (!checking) state_reg == Clear ##1 state_reg == Idle);

  c_spy_window_write :
  cover property (@(posedge clk) disable iff (!checking) acc_write);

  c_spy_capture_cut :
  cover property (@(posedge clk) disable iff (!checking) cut_capture);

  c_spy_play_cut :
  cover property (@(posedge clk) disable iff (!checking) cut_play && left_reg != 8'd0);

  c_spy_reset_in_window :
  cover property (@(posedge clk) reset_seen && !rst_n && state_reg inside {Capture, Play});

endmodule

bind brm_spy brm_spy_chk #(
    .Macros  (N_MACROS),
    .RowWords(MEM_WORDS),
    .NLinks  (N_LINKS)
) u_spy_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .accept           (accept),
    .s_evt_offset     (s_evt_offset),
    .s_evt_advance    (s_evt_advance),
    .s_axis_obj_tdata (s_axis_obj_tdata),
    .s_axis_obj_tvalid(s_axis_obj_tvalid),
    .s_axis_obj_tlast (s_axis_obj_tlast),
    .s_axis_vtx_tdata (s_axis_vtx_tdata),
    .s_axis_vtx_tvalid(s_axis_vtx_tvalid),
    .s_axis_vtx_tlast (s_axis_vtx_tlast),
    .m_axis_obj_tdata (m_axis_obj_tdata),
    .m_axis_obj_tvalid(m_axis_obj_tvalid),
    .m_axis_obj_tlast (m_axis_obj_tlast),
    .m_axis_vtx_tdata (m_axis_vtx_tdata),
    .m_axis_vtx_tvalid(m_axis_vtx_tvalid),
    .m_axis_vtx_tlast (m_axis_vtx_tlast),
    .state_reg        (state_reg),
    .age_reg          (age_reg),
    .left_reg         (left_reg),
    .play_start       (play_start),
    .replacing        (replacing),
    .capture_write    (capture_write),
    .zero_write       (zero_write),
    .play_read        (play_read),
    .acc_read         (acc_read),
    .acc_write        (acc_write),
    .acc_reg          (acc_reg),
    .ram_we           (ram_we),
    .ram_ce           (ram_ce),
    .ram_addr         (ram_addr),
    .s_evt_valid      (s_evt_valid),
    .s_reg_addr       (s_reg_addr),
    .s_reg_wdata      (s_reg_wdata),
    .s_reg_strb       (s_reg_strb),
    .m_reg_ready      (m_reg_ready),
    .m_reg_error      (m_reg_error),
    .stop             (stop),
    .s_reg_wr         (s_reg_wr),
    .s_reg_rd         (s_reg_rd),
    .out_start        (out_start),
    .push_ptr_reg     (push_ptr_reg),
    .pop_ptr_reg      (pop_ptr_reg)
);
`default_nettype wire
