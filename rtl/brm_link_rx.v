`include "brm_defs.vh"

// Object link receiver. We register each link beat and run the packet state
// machine on the registered beat, so every rx_* window input from
// brm_event_seq describes the beat in the input register. Objects leave with
// their position, one close marker leaves per armed event, and CRC, framing and
// id errors stay set until the next rx_start.
module brm_link_rx #(
    parameter MAX_OBJ = 20
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tvalid,
    input  wire        s_axis_tlast,
    input  wire        rx_start,
    input  wire [31:0] rx_id,
    input  wire [ 2:0] rx_slot,
    input  wire        rx_win_hdr,
    input  wire        rx_win_evt,
    input  wire        rx_deadline,
    output wire        m_obj_valid,
    output wire [46:0] m_obj_data,
    output wire [ 4:0] m_obj_pos,
    output wire        m_eoe,
    output wire        m_err_crc,
    output wire        m_err_framing,
    output wire        m_err_id
);

  localparam DATA_W = `BRM_DATA_W;
  localparam PAYLOAD_W = `BRM_PAYLOAD_W;
  localparam POS_W = `BRM_POS_W;
  localparam CRC_W = 32;
  localparam [POS_W-1:0] POS_LIMIT = MAX_OBJ[POS_W-1:0];

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_CLOSED = 2'd0;
  localparam [STATE_W-1:0] ST_HEADER = 2'd1;
  localparam [STATE_W-1:0] ST_BODY = 2'd2;
  localparam [STATE_W-1:0] ST_DISCARD = 2'd3;

  // CRC-32 of one word, bit 63 first
  function [CRC_W-1:0] crc32_word;
    input [CRC_W-1:0] crc_in;
    input [DATA_W-1:0] word;
    integer bit_index;
    reg [CRC_W-1:0] crc;
    begin
      crc = crc_in;
      for (bit_index = DATA_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        crc = {crc[CRC_W-2:0], 1'b0} ^ ((crc[CRC_W-1] ^ word[bit_index]) ? `BRM_CRC32_POLY : {CRC_W{1'b0}});
      end
      crc32_word = crc;
    end
  endfunction

  // Input register
  reg beat_valid_reg;
  reg beat_last_reg;
  reg [DATA_W-1:0] beat_data_reg;

  // Packet state
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [POS_W-1:0] count_reg;
  reg [POS_W-1:0] count_next;
  reg [CRC_W-1:0] crc_reg;
  reg [CRC_W-1:0] crc_next;

  // Outputs
  reg obj_valid_reg;
  reg obj_valid_next;
  reg [PAYLOAD_W-1:0] obj_data_reg;
  reg [POS_W-1:0] obj_pos_reg;
  reg eoe_reg;
  reg eoe_next;
  reg err_crc_reg;
  reg err_crc_next;
  reg err_framing_reg;
  reg err_framing_next;
  reg err_id_reg;
  reg err_id_next;

  // Event start arms the receiver for the beat in the register
  wire [STATE_W-1:0] state_cur = rx_start ? ST_HEADER : state_reg;
  wire [POS_W-1:0] count_cur = rx_start ? {POS_W{1'b0}} : count_reg;
  wire err_crc_cur = err_crc_reg & ~rx_start;
  wire err_framing_cur = err_framing_reg & ~rx_start;
  wire err_id_cur = err_id_reg & ~rx_start;

  // Beat decode
  wire [7:0] beat_marker = beat_data_reg[`BRM_HDR_MARK];
  wire is_header = beat_marker == `BRM_HDR_MARKER;
  wire is_trailer = beat_marker == `BRM_TRL_MARKER;
  wire                id_mismatch = (beat_data_reg[`BRM_HDR_ID] != rx_id) |
                                    (beat_data_reg[`BRM_HDR_SLOT] != rx_slot);
  wire crc_mismatch = beat_data_reg[`BRM_TRL_CRC] != crc_reg;
  wire [CRC_W-1:0] crc_base = (state_cur == ST_HEADER) ? `BRM_CRC32_INIT : crc_reg;
  wire [CRC_W-1:0] crc_word = crc32_word(crc_base, beat_data_reg);

  always @* begin
    state_next       = state_cur;
    count_next       = count_cur;
    crc_next         = crc_reg;
    obj_valid_next   = 1'b0;
    eoe_next         = 1'b0;
    err_crc_next     = err_crc_cur;
    err_framing_next = err_framing_cur;
    err_id_next      = err_id_cur;

    if (beat_valid_reg && !rx_win_evt) begin
      err_framing_next = 1'b1;
    end else if (beat_valid_reg) begin
      case (state_cur)
        ST_HEADER: begin
          if (!is_header) begin
            err_framing_next = 1'b1;
          end else if (!rx_win_hdr) begin
            // A late header that carries TLAST also ends the packet
            err_framing_next = 1'b1;
            state_next       = beat_last_reg ? ST_CLOSED : ST_DISCARD;
            eoe_next         = beat_last_reg;
          end else if (beat_last_reg) begin
            err_framing_next = 1'b1;
            state_next       = ST_CLOSED;
            eoe_next         = 1'b1;
          end else begin
            err_id_next = err_id_cur | id_mismatch;
            crc_next    = crc_word;
            count_next  = {POS_W{1'b0}};
            state_next  = ST_BODY;
          end
        end

        ST_BODY: begin
          if (beat_last_reg) begin
            err_framing_next = err_framing_cur | ~is_trailer;
            err_crc_next     = err_crc_cur | crc_mismatch;
            state_next       = ST_CLOSED;
            eoe_next         = 1'b1;
          end else if (count_cur == POS_LIMIT) begin
            err_framing_next = 1'b1;
            state_next       = ST_DISCARD;
          end else begin
            obj_valid_next = 1'b1;
            crc_next       = crc_word;
            count_next     = count_cur + 1'b1;
          end
        end

        ST_DISCARD: begin
          if (beat_last_reg) begin
            state_next = ST_CLOSED;
            eoe_next   = 1'b1;
          end
        end

        default: begin
          err_framing_next = 1'b1;
        end
      endcase
    end

    // Deadline close
    if (rx_deadline && state_cur != ST_CLOSED) begin
      err_framing_next = 1'b1;
      state_next       = ST_CLOSED;
      eoe_next         = 1'b1;
    end
  end

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg  <= 1'b0;
      state_reg       <= ST_CLOSED;
      count_reg       <= {POS_W{1'b0}};
      crc_reg         <= `BRM_CRC32_INIT;
      obj_valid_reg   <= 1'b0;
      eoe_reg         <= 1'b0;
      err_crc_reg     <= 1'b0;
      err_framing_reg <= 1'b0;
      err_id_reg      <= 1'b0;
    end else begin
      beat_valid_reg  <= s_axis_tvalid;
      state_reg       <= state_next;
      count_reg       <= count_next;
      crc_reg         <= crc_next;
      obj_valid_reg   <= obj_valid_next;
      eoe_reg         <= eoe_next;
      err_crc_reg     <= err_crc_next;
      err_framing_reg <= err_framing_next;
      err_id_reg      <= err_id_next;
    end
  end

  // Data path
  always @(posedge clk) begin
    beat_last_reg <= s_axis_tlast;
    beat_data_reg <= s_axis_tdata;
    obj_data_reg  <= beat_data_reg[`BRM_OBJ_PAYLOAD];
    obj_pos_reg   <= count_cur;
  end

  assign m_obj_valid   = obj_valid_reg;
  assign m_obj_data    = obj_data_reg;
  assign m_obj_pos     = obj_pos_reg;
  assign m_eoe         = eoe_reg;
  assign m_err_crc     = err_crc_reg;
  assign m_err_framing = err_framing_reg;
  assign m_err_id      = err_id_reg;

endmodule
