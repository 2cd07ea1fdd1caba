`include "brm_defs.vh"

// Vertex link receiver. The first beat of the event window is the vertex
// word, checked for TLAST, CRC-8 and the low id byte. A repeated, late or
// missing word is a framing error. Flags and the vertex are held for the event
// and cleared by rx_start.
module brm_vtx_rx (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tvalid,
    input  wire        s_axis_tlast,
    input  wire        rx_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // The vertex word carries only the low byte of the event id
    input  wire [31:0] rx_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        rx_win_evt,
    input  wire        rx_deadline,
    output wire        m_err_crc,
    output wire        m_err_framing,
    output wire        m_err_id,
    output wire [ 9:0] m_zpv,
    output wire        m_zpv_valid
);

  localparam DATA_W = `BRM_DATA_W;
  localparam CRC_W = 8;
  localparam COVER_W = 56;
  localparam Z0_W = `BRM_Z0_W;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_WAIT = 2'd1;
  localparam [STATE_W-1:0] ST_DONE = 2'd2;

  // CRC-8 of the covered bits, bit 55 first
  function [CRC_W-1:0] crc8_word;
    input [COVER_W-1:0] word;
    integer bit_index;
    reg [CRC_W-1:0] crc;
    begin
      crc = `BRM_CRC8_INIT;
      for (bit_index = COVER_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        crc = {crc[CRC_W-2:0], 1'b0} ^ ((crc[CRC_W-1] ^ word[bit_index]) ? `BRM_CRC8_POLY : {CRC_W{1'b0}});
      end
      crc8_word = crc;
    end
  endfunction

  reg beat_valid_reg;
  reg beat_last_reg;
  reg [DATA_W-1:0] beat_data_reg;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg err_crc_reg;
  reg err_crc_next;
  reg err_framing_reg;
  reg err_framing_next;
  reg err_id_reg;
  reg err_id_next;
  reg [Z0_W-1:0] zpv_reg;
  reg [Z0_W-1:0] zpv_next;
  reg zpv_valid_reg;
  reg zpv_valid_next;

  wire [STATE_W-1:0] state_cur = rx_start ? ST_WAIT : state_reg;

  // Word checks
  wire crc_bad = crc8_word(beat_data_reg[`BRM_VTX_CRC_COVER]) != beat_data_reg[`BRM_VTX_CRC];
  wire id_bad = beat_data_reg[`BRM_VTX_ID] != rx_id[7:0];
  wire word_good = beat_last_reg & ~crc_bad & ~id_bad;

  always @* begin
    state_next       = state_cur;
    err_crc_next     = err_crc_reg & ~rx_start;
    err_framing_next = err_framing_reg & ~rx_start;
    err_id_next      = err_id_reg & ~rx_start;
    zpv_next         = zpv_reg;
    zpv_valid_next   = zpv_valid_reg & ~rx_start;

    if (beat_valid_reg) begin
      if (rx_win_evt && state_cur == ST_WAIT) begin
        err_framing_next = err_framing_next | ~beat_last_reg;
        err_crc_next     = err_crc_next | crc_bad;
        err_id_next      = err_id_next | id_bad;
        zpv_next         = beat_data_reg[`BRM_VTX_Z0];
        zpv_valid_next   = word_good & beat_data_reg[`BRM_VTX_VALID];
        state_next       = ST_DONE;
      end else begin
        err_framing_next = 1'b1;
      end
    end

    // Missing word
    if (rx_deadline && state_cur == ST_WAIT) begin
      err_framing_next = 1'b1;
      state_next       = ST_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg  <= 1'b0;
      state_reg       <= ST_IDLE;
      err_crc_reg     <= 1'b0;
      err_framing_reg <= 1'b0;
      err_id_reg      <= 1'b0;
      zpv_reg         <= {Z0_W{1'b0}};
      zpv_valid_reg   <= 1'b0;
    end else begin
      beat_valid_reg  <= s_axis_tvalid;
      state_reg       <= state_next;
      err_crc_reg     <= err_crc_next;
      err_framing_reg <= err_framing_next;
      err_id_reg      <= err_id_next;
      zpv_reg         <= zpv_next;
      zpv_valid_reg   <= zpv_valid_next;
    end
  end

  always @(posedge clk) begin
    beat_last_reg <= s_axis_tlast;
    beat_data_reg <= s_axis_tdata;
  end

  assign m_err_crc     = err_crc_reg;
  assign m_err_framing = err_framing_reg;
  assign m_err_id      = err_id_reg;
  assign m_zpv         = zpv_reg;
  assign m_zpv_valid   = zpv_valid_reg;

endmodule
