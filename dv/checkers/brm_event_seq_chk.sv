`default_nettype none
// Bound checker for brm_event_seq
`include "brm_defs.vh"

module brm_event_seq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_evt_valid,
    input logic [ 2:0] s_evt_offset,
    input logic [ 2:0] s_evt_advance,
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
    input logic        out_retire,
    input logic [ 2:0] out_ctx,
    input logic [31:0] out_id,
    input logic [15:0] out_flags,
    input logic        ev_flagged
);

  // Port cycles from T0, one ahead of the schedule for the strobe copies
  localparam int Period = `BRM_EVENT_PERIOD;
  localparam int TLink = `BRM_T_FLAGS;
  localparam int TClose = `BRM_T_CLOSE - 1;
  localparam int TLoad = `BRM_T_LOAD - 1;
  localparam int SlotPeriod = `BRM_SLOT_PERIOD;
  localparam int TOut = `BRM_T_OUT_FIRST - 2;
  localparam int DeadlineToLink = TLink - `BRM_T_DEADLINE;
  localparam int OutBeats = `BRM_OUT_BEATS;
  localparam int Depth = `BRM_N_CTX;
  localparam int Never = 1000;

  // A chip drives the reset from a flop, which can be high at the first
  // edge, so nothing is judged before a reset has been seen
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  // Start rule. A start that only its advance lets in makes the newest
  // event give way.
  int   age_reg;
  int   hold_reg;
  int   since_out_reg;
  int   since_retire_reg;
  logic acceptable;
  logic accept;
  logic give_way;

  assign acceptable = age_reg + int'(s_evt_advance) >= Period + int'(s_evt_offset);
  assign accept = s_evt_valid && acceptable;
  assign give_way = accept && age_reg < Period + int'(s_evt_offset);

  // Events in flight, newest first, each with its age (cycles since its T0)
  // until its output cycle, whether it gave way, and the context of its
  // first load
  int         event_age_reg   [Depth];
  logic       event_yield_reg [Depth];
  logic [2:0] event_ctx_reg   [Depth];
  int         event_age_next  [Depth];
  logic       event_yield_next[Depth];
  logic [2:0] event_ctx_next  [Depth];

  logic       due_link;
  logic       due_close;
  logic [2:0] due_load;
  logic [2:0] due_pop;
  logic       due_out;
  logic       due_out_yield;
  logic [2:0] due_load_ctx;
  logic [2:0] due_out_ctx;
  logic       spacing_ok;

  always_comb begin
    due_link      = 1'b0;
    due_close     = 1'b0;
    due_load      = 3'b000;
    due_pop       = 3'b000;
    due_out       = 1'b0;
    due_out_yield = 1'b0;
    due_load_ctx  = 3'd0;
    due_out_ctx   = 3'd0;
    for (int i = 0; i < Depth; i++) begin
      if (event_age_reg[i] == TLink) due_link = 1'b1;
      if (event_age_reg[i] == TClose) due_close = 1'b1;
      for (int j = 0; j < 3; j++) begin
        if (event_age_reg[i] == TLoad + SlotPeriod * j) begin
          due_pop[j]   = 1'b1;
          due_load[j]  = !event_yield_reg[i];
          due_load_ctx = event_ctx_reg[i];
        end
      end
      if (event_age_reg[i] == TOut) begin
        due_out       = 1'b1;
        due_out_yield = event_yield_reg[i];
        due_out_ctx   = event_ctx_reg[i];
      end
    end

    // The new T0 lies 60 or more cycles after the newest event that still
    // loads its regions
    spacing_ok = 1'b1;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (event_age_reg[i] <= TOut && !event_yield_reg[i] && !(give_way && i == 0))
        spacing_ok = event_age_reg[i] - int'(s_evt_offset) >= Period;
    end

    for (int i = 0; i < Depth; i++) begin
      event_age_next[i]   = (event_age_reg[i] >= TOut) ? Never : event_age_reg[i] + 1;
      event_yield_next[i] = event_yield_reg[i] || (give_way && i == 0);
      event_ctx_next[i]   = event_ctx_reg[i];
      if (load_start && load_slot == 2'd0 && event_age_reg[i] == TLoad)
        event_ctx_next[i] = load_ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_reg          <= Never;
      hold_reg         <= 0;
      since_out_reg    <= Never;
      since_retire_reg <= Never;
      for (int i = 0; i < Depth; i++) begin
        event_age_reg[i]   <= Never;
        event_yield_reg[i] <= 1'b0;
        event_ctx_reg[i]   <= 3'd0;
      end
    end else begin
      if (accept) age_reg <= int'(s_evt_offset) + 1;
      else if (age_reg < Never) age_reg <= age_reg + 1;

      if (accept) begin
        event_age_reg[0]   <= int'(s_evt_offset) + 1;
        event_yield_reg[0] <= 1'b0;
        event_ctx_reg[0]   <= 3'd0;
        for (int i = 1; i < Depth; i++) begin
          event_age_reg[i]   <= event_age_next[i-1];
          event_yield_reg[i] <= event_yield_next[i-1];
          event_ctx_reg[i]   <= event_ctx_next[i-1];
        end
      end else begin
        event_age_reg   <= event_age_next;
        event_yield_reg <= event_yield_next;
        event_ctx_reg   <= event_ctx_next;
      end

      if (out_start) hold_reg <= OutBeats - 1;
      else if (hold_reg > 0) hold_reg <= hold_reg - 1;

      if (out_start) since_out_reg <= 1;
      else if (since_out_reg < Never) since_out_reg <= since_out_reg + 1;

      if (out_retire) since_retire_reg <= 1;
      else if (since_retire_reg < Never) since_retire_reg <= since_retire_reg + 1;
    end
  end

  // Event starts
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!checking) s_evt_valid |-> acceptable)
  else
    $error(
        "event start %0d cycles after the previous T0 (offset %0d, advance %0d)",
        age_reg,
        s_evt_offset,
        s_evt_advance
    );

  a_start_rule :
  assert property (@(posedge clk) disable iff (!checking) rx_start == accept)
  else $error("rx_start %0b against the start rule %0b", rx_start, accept);

  a_advance_offset :
  assert property (@(posedge clk) disable iff (!checking)
      s_evt_valid && s_evt_advance != 3'd0 |-> s_evt_offset == 3'd0)
  else $error("start with advance %0d and offset %0d", s_evt_advance, s_evt_offset);

  a_load_spacing :
  assert property (@(posedge clk) disable iff (!checking) accept |-> spacing_ok)
  else
    $error(
        "T0 under %0d cycles after the newest event that loads (ages %0d %0d %0d)",
        Period,
        event_age_reg[0],
        event_age_reg[1],
        event_age_reg[2]
    );

  a_event_is_start :
  assert property (@(posedge clk) disable iff (!checking) ev_event == rx_start)
  else $error("ev_event and rx_start differ");

  // Receiver windows
  a_start_in_hdr_window :
  assert property (@(posedge clk) disable iff (!checking) rx_start |-> rx_win_hdr)
  else $error("rx_start outside the header window");

  a_hdr_in_evt_window :
  assert property (@(posedge clk) disable iff (!checking) rx_win_hdr |-> rx_win_evt)
  else $error("header window outside the event window");

  a_deadline_after_window :
  assert property (@(posedge clk) disable iff (!checking) rx_deadline |-> $past(
      rx_win_evt
  ) && !rx_win_evt)
  else $error("deadline not right after the event window");

  /* verilator lint_off TICKCOUNT */
  a_link_after_deadline :
  assert property (@(posedge clk) disable iff (!checking) ev_link_valid |-> $past(
      rx_deadline, DeadlineToLink
  ))
  else $error("ev_link_valid not %0d cycles after the deadline", DeadlineToLink);
  /* verilator lint_on TICKCOUNT */

  // Strobes on the schedule. An event that gave way keeps its bank pops and
  // its retire strobe, but loads no region and starts no output.
  a_link_on_schedule :
  assert property (@(posedge clk) disable iff (!checking) ev_link_valid == due_link)
  else $error("ev_link_valid %0b, an event at cycle %0d: %0b", ev_link_valid, TLink, due_link);

  a_close_on_schedule :
  assert property (@(posedge clk) disable iff (!checking) rgn_close == due_close)
  else $error("rgn_close %0b, an event at cycle %0d: %0b", rgn_close, TClose, due_close);

  a_pop_on_schedule :
  assert property (@(posedge clk) disable iff (!checking) load_pop == due_pop)
  else $error("load_pop %03b, events due for slots %03b", load_pop, due_pop);

  a_load_on_schedule :
  assert property (@(posedge clk) disable iff (!checking) load_start == (due_load != 3'b000))
  else $error("load_start %0b, events due to load slots %03b", load_start, due_load);

  a_load_ctx_kept :
  assert property (@(posedge clk) disable iff (!checking)
      load_start && load_slot != 2'd0 |-> load_ctx == due_load_ctx)
  else $error("slot %0d load with context %0d, slot 0 had %0d", load_slot, load_ctx, due_load_ctx);

  a_retire_on_schedule :
  assert property (@(posedge clk) disable iff (!checking) out_retire == due_out)
  else $error("out_retire %0b, an event at cycle %0d: %0b", out_retire, TOut, due_out);

  a_out_on_schedule :
  assert property (@(posedge clk) disable iff (!checking) out_start == (due_out && !due_out_yield))
  else
    $error(
        "out_start %0b, an event at cycle %0d: %0b (gave way %0b)",
        out_start,
        TOut,
        due_out,
        due_out_yield
    );

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!checking) out_start |-> since_out_reg >= Period)
  else $error("out_start %0d cycles after the previous one", since_out_reg);

  a_out_ctx_kept :
  assert property (@(posedge clk) disable iff (!checking) out_start |-> out_ctx == due_out_ctx)
  else $error("output start with context %0d, its loads had %0d", out_ctx, due_out_ctx);

  a_pop0_after_close :
  assert property (@(posedge clk) disable iff (!checking) rgn_close |=> load_pop[0])
  else $error("no slot 0 bank pop after rgn_close");

  a_pop0_only_after_close :
  assert property (@(posedge clk) disable iff (!checking) load_pop[0] |-> $past(rgn_close))
  else $error("slot 0 bank pop without rgn_close");

  a_load_slot_range :
  assert property (@(posedge clk) disable iff (!checking) load_start |-> load_slot != 2'd3)
  else $error("load of slot 3, which does not exist");

  // Bank pops against the decode of the load strobe and slot
  a_load_pop_decode :
  assert property (@(posedge clk) disable iff (!checking)
      load_start |-> load_pop == 3'(3'b001 << load_slot))
  else $error("load_pop %b with load_start and load_slot %0d", load_pop, load_slot);

  a_report_after_close :
  assert property (@(posedge clk) disable iff (!checking) rpt_valid |-> $past(rgn_close))
  else $error("close report not one cycle after rgn_close");

  // Output fields
  a_out_hold :
  assert property (@(posedge clk) disable iff (!checking) hold_reg > 0 && !out_start |-> $stable(
      out_id
  ) && $stable(
      out_flags
  ))
  else $error("out_id or out_flags changed within the output window");

  a_out_error_bit :
  assert property (@(posedge clk) disable iff (!checking)
      out_start |-> out_flags[`BRM_FLAG_ERROR] == (out_flags[`BRM_FLAG_CRC] |
                                                   out_flags[`BRM_FLAG_FRAMING] |
                                                   out_flags[`BRM_FLAG_ID] |
                                                   out_flags[`BRM_FLAG_VERTEX] |
                                                   out_flags[`BRM_FLAG_OVERRUN] |
                                                   out_flags[`BRM_FLAG_SUBST]))
  else $error("error flag is not the OR of the error causes (flags 0x%04x)", out_flags);

  a_flagged :
  assert property (@(posedge clk) disable iff (!checking)
      ev_flagged == (out_start && out_flags[`BRM_FLAG_ERROR]))
  else $error("ev_flagged does not match out_start and the error flag");

  // Cover points
  c_event_latest_offset :
  cover property (@(posedge clk) disable iff (!checking)
      s_evt_valid && s_evt_offset == 3'd7 && age_reg >= Period + 7);

  c_event_advance_seven :
  cover property (@(posedge clk) disable iff (!checking) accept && s_evt_advance == 3'd7);

  c_event_give_way :
  cover property (@(posedge clk) disable iff (!checking) give_way);

  c_event_give_way_twice :
  cover property (@(posedge clk) disable iff (!checking) give_way && event_yield_reg[1]);

  c_event_retire_without_output :
  cover property (@(posedge clk) disable iff (!checking) out_retire && !out_start);

  c_event_output_soon_after_retire :
  cover property (@(posedge clk) disable iff (!checking) out_start && since_retire_reg < Period);

  c_event_output_spacing_least :
  cover property (@(posedge clk) disable iff (!checking) out_start && since_out_reg == Period);

  c_event_flag_crc :
  cover property (@(posedge clk) disable iff (!checking) out_start && out_flags[`BRM_FLAG_CRC]);

  c_event_flag_framing :
  cover property (@(posedge clk) disable iff (!checking) out_start && out_flags[`BRM_FLAG_FRAMING]);

  c_event_flag_id :
  cover property (@(posedge clk) disable iff (!checking) out_start && out_flags[`BRM_FLAG_ID]);

  c_event_flag_vertex :
  cover property (@(posedge clk) disable iff (!checking) out_start && out_flags[`BRM_FLAG_VERTEX]);

  c_event_flag_overrun :
  cover property (@(posedge clk) disable iff (!checking) out_start && out_flags[`BRM_FLAG_OVERRUN]);

  c_event_flag_truncated :
  cover property (@(posedge clk) disable iff (!checking) out_start && out_flags[`BRM_FLAG_TRUNC]);

  c_event_epoch_odd :
  cover property (@(posedge clk) disable iff (!checking) out_start && out_flags[`BRM_FLAG_EPOCH]);

  c_event_reset_in_window :
  cover property (@(posedge clk) !rst_n && age_reg < Period);

endmodule

bind brm_event_seq brm_event_seq_chk u_event_seq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_evt_valid  (s_evt_valid),
    .s_evt_offset (s_evt_offset),
    .s_evt_advance(s_evt_advance),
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
    .out_retire   (out_retire),
    .out_ctx      (out_ctx),
    .out_id       (out_id),
    .out_flags    (out_flags),
    .ev_flagged   (ev_flagged)
);
`default_nettype wire
