`default_nettype none
`include "brm_defs.vh"

// Bound checks of the output packer
module brm_packer_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_start,
    input logic [             5:0] in_tok,
    input logic                    out_start,
    input logic [   `BRM_ID_W-1:0] out_id,
    input logic [`BRM_FLAGS_W-1:0] out_flags,
    input logic [ `BRM_DATA_W-1:0] m_axis_tdata,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tlast,
    input logic [`BRM_TUSER_W-1:0] m_axis_tuser,
    input logic [             1:0] write_ptr,
    input logic                    beat_active,
    input logic [             3:0] beat_word,
    input logic [             1:0] beat_entry
);

  localparam int RING = `BRM_OUT_RING;
  localparam int BEATS = `BRM_OUT_BEATS;
  localparam int N_OUT = `BRM_N_OUT_CAND;
  localparam int N_SLOTS = 3;
  localparam int SLOT_PERIOD = `BRM_SLOT_PERIOD;
  localparam int EVENT_PERIOD = `BRM_EVENT_PERIOD;

  // A ring entry is pending from its write until the packer has loaded the
  // last word of a region read from it.
  logic        [        RING-1:0] pending;
  int                             beat;
  logic        [`BRM_TUSER_W-1:0] event_tuser;
  logic                           event_error;

  int unsigned                    since_write;
  int unsigned                    since_out;
  logic                           written;
  logic                           sent;

  wire                            sending = beat < BEATS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending     <= '0;
      beat        <= BEATS;
      since_write <= 0;
      since_out   <= 0;
      written     <= 1'b0;
      sent        <= 1'b0;
    end else begin
      if (since_write < 1000) since_write <= since_write + 1;
      if (since_out < 1000) since_out <= since_out + 1;

      if (beat_active && (beat_word == 4'(N_OUT - 1))) pending[beat_entry] <= 1'b0;
      if (m_axis_tvalid && (beat < BEATS)) beat <= beat + 1;

      if (out_start) begin
        beat        <= 0;
        since_out   <= 1;
        sent        <= 1'b1;
        event_tuser <= {out_flags, out_id};
        event_error <= out_flags[`BRM_FLAG_ERROR];
      end

      // Region writes
      if (in_start) begin
        pending[write_ptr] <= 1'b1;
        since_write        <= 1;
        written            <= 1'b1;
      end
    end
  end

  a_ring_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> !pending[write_ptr])
  else $error("packer ring entry %0d overwritten before it was sent", write_ptr);

  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_start && written |-> since_write >= SLOT_PERIOD)
  else $error("packer writes %0d cycles apart", since_write);

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) out_start && sent |-> since_out >= EVENT_PERIOD)
  else $error("packer output starts %0d cycles apart", since_out);

  a_slot :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> in_tok[1:0] < N_SLOTS)
  else $error("packer region slot %0d out of range", in_tok[1:0]);

  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |=> m_axis_tvalid)
  else $error("packer beat 0 missing after out_start");

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n) !out_start |=> m_axis_tvalid == sending)
  else $error("packer TVALID %b at beat %0d", m_axis_tvalid, beat);

  a_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (beat == BEATS - 1))
  else $error("packer TLAST %b at beat %0d", m_axis_tlast, beat);

  a_tlast_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tlast |-> m_axis_tvalid)
  else $error("packer TLAST without TVALID");

  a_tuser :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser == event_tuser)
  else $error("packer TUSER %h, expected %h from its event", m_axis_tuser, event_tuser);

  a_error_null :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && event_error |-> m_axis_tdata == '0)
  else $error("packer sent %h in a flagged event", m_axis_tdata);

  a_word_top :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tdata[63:56] == '0)
  else $error("packer word %h has upper bits set", m_axis_tdata);

  // Cover points
  c_packer_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) in_start && $countones(pending) == RING - 1);

  c_packer_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && sent && since_out == EVENT_PERIOD);

  c_packer_flagged :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && out_flags[`BRM_FLAG_ERROR]);

  c_packer_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && out_flags[`BRM_FLAG_TRUNC]);

endmodule

bind brm_packer brm_packer_chk u_packer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_start     (in_start),
    .in_tok       (in_tok),
    .out_start    (out_start),
    .out_id       (out_id),
    .out_flags    (out_flags),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .write_ptr    (write_ptr_reg),
    .beat_active  (beat_active),
    .beat_word    (beat_word),
    .beat_entry   (beat_entry)
);
`default_nettype wire
