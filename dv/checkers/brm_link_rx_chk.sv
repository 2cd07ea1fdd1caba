`default_nettype none
// Bound checker for brm_link_rx
module brm_link_rx_chk #(
    parameter int MAX_OBJ = 20
) (
    input logic       clk,
    input logic       rst_n,
    input logic       rx_start,
    input logic       rx_win_evt,
    input logic       rx_deadline,
    input logic       m_obj_valid,
    input logic [4:0] m_obj_pos,
    input logic       m_eoe,
    input logic       m_err_crc,
    input logic       m_err_framing,
    input logic       m_err_id,
    input logic       beat_valid,
    input logic       beat_last,
    input logic       beat_header,
    input logic [1:0] state,
    input logic       rx_win_hdr
);

  localparam logic [1:0] HeaderState = 2'd1;

  // Open from rx_start until the close marker
  logic       open_reg;
  logic [5:0] obj_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      obj_count_reg <= '0;
    end else begin
      if (rx_start) open_reg <= 1'b1;
      else if (m_eoe) open_reg <= 1'b0;

      if (rx_start) obj_count_reg <= '0;
      else if (m_obj_valid) obj_count_reg <= obj_count_reg + 1'b1;
    end
  end

  // Close marker
  a_eoe_not_with_obj :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_obj_valid && m_eoe))
  else $error("close marker together with an object");

  a_eoe_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_eoe |-> open_reg)
  else $error("close marker without an open event");

  a_closed_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) rx_start |-> !open_reg)
  else $error("event start while the previous event is still open");

  a_closed_by_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) rx_deadline |=> (m_eoe || !open_reg))
  else $error("event not closed at the deadline");

  // Objects
  a_obj_in_event :
  assert property (@(posedge clk) disable iff (!rst_n) m_obj_valid |-> open_reg)
  else $error("object outside an open event");

  a_obj_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) m_obj_valid |-> $past(rx_win_evt))
  else $error("object from a beat outside the event window");

  a_obj_pos_limit :
  assert property (@(posedge clk) disable iff (!rst_n) m_obj_valid |-> m_obj_pos < MAX_OBJ)
  else $error("object position %0d not below %0d", m_obj_pos, MAX_OBJ);

  a_obj_pos_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_obj_valid |-> m_obj_pos == obj_count_reg)
  else $error("object position %0d, expected %0d", m_obj_pos, obj_count_reg);

  // Sticky error flags
  a_crc_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) m_err_crc && !rx_start |=> m_err_crc)
  else $error("CRC flag dropped inside an event");

  a_framing_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) m_err_framing && !rx_start |=> m_err_framing)
  else $error("framing flag dropped inside an event");

  a_id_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) m_err_id && !rx_start |=> m_err_id)
  else $error("id flag dropped inside an event");

  // Cover points
  c_link_full_packet :
  cover property (@(posedge clk) disable iff (!rst_n) m_obj_valid && m_obj_pos == 5'(MAX_OBJ - 1));

  c_link_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n) !m_err_crc ##1 m_err_crc);

  c_link_framing_error :
  cover property (@(posedge clk) disable iff (!rst_n) !m_err_framing ##1 m_err_framing);

  c_link_id_error :
  cover property (@(posedge clk) disable iff (!rst_n) !m_err_id ##1 m_err_id);

  c_link_deadline_close :
  cover property (@(posedge clk) disable iff (!rst_n) rx_deadline && open_reg && !m_eoe ##1 m_eoe);

  c_link_late_header_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_valid && rx_win_evt && !rx_win_hdr && state == HeaderState && beat_header && beat_last);

  // No disable here, because the reset itself is the case
  c_link_reset_open :
  cover property (@(posedge clk) !rst_n && open_reg);

endmodule

bind brm_link_rx brm_link_rx_chk #(
    .MAX_OBJ(MAX_OBJ)
) u_link_rx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_start     (rx_start),
    .rx_win_evt   (rx_win_evt),
    .rx_deadline  (rx_deadline),
    .m_obj_valid  (m_obj_valid),
    .m_obj_pos    (m_obj_pos),
    .m_eoe        (m_eoe),
    .m_err_crc    (m_err_crc),
    .m_err_framing(m_err_framing),
    .m_err_id     (m_err_id),
    .beat_valid   (beat_valid_reg),
    .beat_last    (beat_last_reg),
    .beat_header  (is_header),
    .state        (state_cur),
    .rx_win_hdr   (rx_win_hdr)
);
`default_nettype wire
