`default_nettype none
// Bound checker for brm_event_seq
`include "brm_defs.vh"

module brm_event_seq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_evt_valid,
    input logic [ 2:0] s_evt_offset,
    input logic        rx_start,
    input logic        rx_win_hdr,
    input logic        rx_win_evt,
    input logic        rx_deadline,
    input logic        ev_event,
    input logic        ev_link_valid,
    input logic        rgn_close,
    input logic        rpt_valid,
    input logic        load_start,
    input logic [ 1:0] load_slot,
    input logic [ 2:0] load_pop,
    input logic [ 2:0] load_ctx,
    input logic        out_start,
    input logic [31:0] out_id,
    input logic [15:0] out_flags,
    input logic        ev_flagged
);

  localparam int Period = 60;
  localparam int CloseToOut = 247 - 88;
  localparam int LinkToClose = 88 - 37;
  localparam int DeadlineToLink = 37 - 33;
  localparam int SlotPeriod = 20;
  localparam int OutBeats = 48;

  // Cycles since the T0 of the newest accepted start
  int age_reg;
  int hold_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_reg  <= 1000;
      hold_reg <= 0;
    end else begin
      if (s_evt_valid && age_reg >= Period + int'(s_evt_offset)) age_reg <= int'(s_evt_offset) + 1;
      else if (age_reg < 1000) age_reg <= age_reg + 1;

      if (out_start) hold_reg <= OutBeats - 1;
      else if (hold_reg > 0) hold_reg <= hold_reg - 1;
    end
  end

  // Event starts
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_evt_valid |-> age_reg >= Period + int'(s_evt_offset))
  else $error("event start %0d cycles after the previous T0 (offset %0d)", age_reg, s_evt_offset);

  a_event_is_start :
  assert property (@(posedge clk) disable iff (!rst_n) ev_event == rx_start)
  else $error("ev_event and rx_start differ");

  // Receiver windows
  a_start_in_hdr_window :
  assert property (@(posedge clk) disable iff (!rst_n) rx_start |-> rx_win_hdr)
  else $error("rx_start outside the header window");

  a_hdr_in_evt_window :
  assert property (@(posedge clk) disable iff (!rst_n) rx_win_hdr |-> rx_win_evt)
  else $error("header window outside the event window");

  a_deadline_after_window :
  assert property (@(posedge clk) disable iff (!rst_n) rx_deadline |-> $past(
      rx_win_evt
  ) && !rx_win_evt)
  else $error("deadline not right after the event window");

  // Strobe spacing. The distances are fixed and the $past chains are cheap
  // next to the testbenches that bind this checker.
  /* verilator lint_off TICKCOUNT */
  a_link_after_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) ev_link_valid |-> $past(
      rx_deadline, DeadlineToLink
  ))
  else $error("ev_link_valid not %0d cycles after the deadline", DeadlineToLink);

  a_close_after_link :
  assert property (@(posedge clk) disable iff (!rst_n) rgn_close |-> $past(
      ev_link_valid, LinkToClose
  ))
  else $error("rgn_close not %0d cycles after ev_link_valid", LinkToClose);

  a_load0_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) rgn_close |=> load_start && load_slot == 2'd0)
  else $error("no slot 0 load after rgn_close");

  a_load0_only_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) load_start && load_slot == 2'd0 |-> $past(
      rgn_close
  ))
  else $error("slot 0 load without rgn_close");

  a_load1_after_load0 :
  assert property (@(posedge clk) disable iff (!rst_n) load_start && load_slot == 2'd1 |-> $past(
      load_start && load_slot == 2'd0, SlotPeriod
  ) && $past(
      load_ctx, SlotPeriod
  ) == load_ctx)
  else $error("slot 1 load not %0d cycles after slot 0 of the same context", SlotPeriod);

  a_load2_after_load1 :
  assert property (@(posedge clk) disable iff (!rst_n) load_start && load_slot == 2'd2 |-> $past(
      load_start && load_slot == 2'd1, SlotPeriod
  ) && $past(
      load_ctx, SlotPeriod
  ) == load_ctx)
  else $error("slot 2 load not %0d cycles after slot 1 of the same context", SlotPeriod);

  a_load_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> load_slot != 2'd3)
  else $error("load of slot 3, which does not exist");

  // Bank pops against the decode of the load strobe and slot
  a_load_pop_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_pop == {load_start && load_slot == 2'd2,
                   load_start && load_slot == 2'd1,
                   load_start && load_slot == 2'd0})
  else $error("load_pop %b with load_start %b and load_slot %0d", load_pop, load_start, load_slot);

  a_out_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> $past(rgn_close, CloseToOut))
  else $error("out_start not %0d cycles after rgn_close", CloseToOut);

  /* verilator lint_on TICKCOUNT */

  a_report_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_valid |-> $past(rgn_close))
  else $error("close report not one cycle after rgn_close");

  // Output fields
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_reg > 0 && !out_start |-> $stable(
      out_id
  ) && $stable(
      out_flags
  ))
  else $error("out_id or out_flags changed within the output window");

  a_out_error_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_start |-> out_flags[`BRM_FLAG_ERROR] == (out_flags[`BRM_FLAG_CRC] |
                                                   out_flags[`BRM_FLAG_FRAMING] |
                                                   out_flags[`BRM_FLAG_ID] |
                                                   out_flags[`BRM_FLAG_VERTEX] |
                                                   out_flags[`BRM_FLAG_OVERRUN] |
                                                   out_flags[`BRM_FLAG_SUBST]))
  else $error("error flag is not the OR of the error causes (flags 0x%04x)", out_flags);

  a_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_flagged == (out_start && out_flags[`BRM_FLAG_ERROR]))
  else $error("ev_flagged does not match out_start and the error flag");

  // Cover points
  c_event_latest_offset :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_evt_valid && s_evt_offset == 3'd7 && age_reg >= Period + 7);

  c_event_flag_crc :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && out_flags[`BRM_FLAG_CRC]);

  c_event_flag_framing :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && out_flags[`BRM_FLAG_FRAMING]);

  c_event_flag_id :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && out_flags[`BRM_FLAG_ID]);

  c_event_flag_vertex :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && out_flags[`BRM_FLAG_VERTEX]);

  c_event_flag_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && out_flags[`BRM_FLAG_OVERRUN]);

  c_event_flag_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && out_flags[`BRM_FLAG_TRUNC]);

  c_event_epoch_odd :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && out_flags[`BRM_FLAG_EPOCH]);

  c_event_reset_in_window :
  cover property (@(posedge clk) !rst_n && age_reg < Period);

endmodule

bind brm_event_seq brm_event_seq_chk u_event_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_evt_valid  (s_evt_valid),
    .s_evt_offset (s_evt_offset),
    .rx_start     (rx_start),
    .rx_win_hdr   (rx_win_hdr),
    .rx_win_evt   (rx_win_evt),
    .rx_deadline  (rx_deadline),
    .ev_event     (ev_event),
    .ev_link_valid(ev_link_valid),
    .rgn_close    (rgn_close),
    .rpt_valid    (rpt_valid),
    .load_start   (load_start),
    .load_slot    (load_slot),
    .load_pop     (load_pop),
    .load_ctx     (load_ctx),
    .out_start    (out_start),
    .out_id       (out_id),
    .out_flags    (out_flags),
    .ev_flagged   (ev_flagged)
);
`default_nettype wire
