`default_nettype none
// Spy memory port proof harness
`include "brm_defs.vh"

module brm_spy_formal (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    s_evt_valid,
    input logic [                   `BRM_ID_W-1:0] s_evt_id,
    input logic [               `BRM_OFFSET_W-1:0] s_evt_offset,
    input logic [               `BRM_OFFSET_W-1:0] s_evt_advance,
    input logic [`BRM_N_OBJ_LINKS*`BRM_DATA_W-1:0] s_axis_obj_tdata,
    input logic [            `BRM_N_OBJ_LINKS-1:0] s_axis_obj_tvalid,
    input logic [            `BRM_N_OBJ_LINKS-1:0] s_axis_obj_tlast,
    input logic [                 `BRM_DATA_W-1:0] s_axis_vtx_tdata,
    input logic                                    s_axis_vtx_tvalid,
    input logic                                    s_axis_vtx_tlast,
    input logic [                   `BRM_ID_W-1:0] rx_id,
    input logic                                    out_start,
    input logic                                    s_reg_wr,
    input logic                                    s_reg_rd,
    input logic [             `BRM_REG_ADDR_W-1:0] s_reg_addr,
    input logic [                            31:0] s_reg_wdata,
    input logic [                             3:0] s_reg_strb,
    input logic                                    cnt_clear
);

  localparam logic [2:0] Idle = 3'd0;
  localparam logic [2:0] CaptureArmed = 3'd1;
  localparam logic [2:0] Capturing = 3'd2;
  localparam logic [2:0] CaptureFinishing = 3'd3;
  localparam logic [2:0] PlayPreparing = 3'd4;
  localparam logic [2:0] PlayArmed = 3'd5;
  localparam logic [2:0] Playing = 3'd6;
  localparam logic [2:0] Clearing = 3'd7;
  localparam logic [5:0] WordAddr = 6'd5;
  localparam logic [5:0] WordData = 6'd6;
  localparam logic [5:0] RowWords = 6'd48;
  localparam int Macros = 6;

  logic [`BRM_N_OBJ_LINKS*`BRM_DATA_W-1:0] obj_tdata;
  logic [            `BRM_N_OBJ_LINKS-1:0] obj_tvalid;
  logic [            `BRM_N_OBJ_LINKS-1:0] obj_tlast;
  logic [                 `BRM_DATA_W-1:0] vtx_tdata;
  logic                                    vtx_tvalid;
  logic                                    vtx_tlast;
  logic [                   `BRM_ID_W-1:0] played_id;
  logic                                    playback;
  logic [                            31:0] reg_rdata;
  logic                                    reg_ready;
  logic                                    reg_error;

  brm_spy dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_evt_valid      (s_evt_valid),
      .s_evt_id         (s_evt_id),
      .s_evt_offset     (s_evt_offset),
      .s_evt_advance    (s_evt_advance),
      .s_axis_obj_tdata (s_axis_obj_tdata),
      .s_axis_obj_tvalid(s_axis_obj_tvalid),
      .s_axis_obj_tlast (s_axis_obj_tlast),
      .s_axis_vtx_tdata (s_axis_vtx_tdata),
      .s_axis_vtx_tvalid(s_axis_vtx_tvalid),
      .s_axis_vtx_tlast (s_axis_vtx_tlast),
      .m_axis_obj_tdata (obj_tdata),
      .m_axis_obj_tvalid(obj_tvalid),
      .m_axis_obj_tlast (obj_tlast),
      .m_axis_vtx_tdata (vtx_tdata),
      .m_axis_vtx_tvalid(vtx_tvalid),
      .m_axis_vtx_tlast (vtx_tlast),
      .rx_id            (rx_id),
      .m_rx_id          (played_id),
      .out_start        (out_start),
      .m_out_playback   (playback),
      .s_reg_wr         (s_reg_wr),
      .s_reg_rd         (s_reg_rd),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_strb       (s_reg_strb),
      .m_reg_rdata      (reg_rdata),
      .m_reg_ready      (reg_ready),
      .m_reg_error      (reg_error),
      .cnt_clear        (cnt_clear)
  );

  // Macro ports and the SPY_STATUS state
  logic [Macros-1:0] ram_ce;
  logic              ram_we;
  logic [       5:0] ram_addr;
  logic [       2:0] state;

  for (genvar m = 0; m < Macros; m++) begin : g_macro
    assign ram_ce[m] = dut.g_macro[m].u_ram.ce;
  end

  assign ram_we = dut.g_macro[0].u_ram.we;
  assign ram_addr = dut.g_macro[0].u_ram.addr;
  assign state = dut.state_reg;

  logic ram_read;
  logic ram_write;

  assign ram_read  = (ram_ce != '0) && !ram_we;
  assign ram_write = (ram_ce != '0) && ram_we;

  // Starts that end a capture or a playback, and the live links after them.
  // Only the valid bits are compared with the live ones, because the data
  // bits take the proof from seconds to minutes, and the testbenches compare
  // every bit in every cycle.
  logic accept;
  logic cut_capture;
  logic cut_play;
  logic cut_capture_reg;
  logic cut_play_reg;
  logic live_after_cut_reg;
  logic live_valid;

  assign accept = dut.accept;
  assign cut_capture = accept && state == Capturing;
  assign cut_play = accept && state == Playing;
  assign live_valid = !dut.replacing && obj_tvalid == s_axis_obj_tvalid &&
      vtx_tvalid == s_axis_vtx_tvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_capture_reg    <= 1'b0;
      cut_play_reg       <= 1'b0;
      live_after_cut_reg <= 1'b0;
    end else begin
      cut_capture_reg    <= cut_capture;
      cut_play_reg       <= cut_play;
      live_after_cut_reg <= cut_play || (live_after_cut_reg && !accept);
    end
  end

  // Register accesses, SPY_ADDR and the memory window
  logic       started = 1'b0;
  logic       open_reg;
  logic       refused_reg;
  logic [5:0] addr_row_reg;
  logic [5:0] addr_word_reg;
  logic [1:0] window_reg;
  logic       window_write_reg;
  logic [5:0] window_row_reg;
  logic [2:0] window_macro_reg;

  logic       strobe;
  logic [5:0] word;
  logic       data_access;

  assign strobe = s_reg_wr || s_reg_rd;
  assign word = s_reg_addr[7:2];
  assign data_access = strobe && (word == WordData);

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      open_reg      <= 1'b0;
      refused_reg   <= 1'b0;
      addr_row_reg  <= '0;
      addr_word_reg <= '0;
      window_reg    <= '0;
    end else begin
      if (strobe) begin
        open_reg    <= 1'b1;
        refused_reg <= data_access && (state != Idle);
      end else if (reg_ready) begin
        open_reg <= 1'b0;
      end

      if (s_reg_wr && word == WordAddr) begin
        if (s_reg_strb[0]) addr_word_reg <= s_reg_wdata[5:0];
        if (s_reg_strb[1]) addr_row_reg <= s_reg_wdata[13:8];
      end

      if (data_access && state == Idle && addr_word_reg < RowWords) begin
        window_reg       <= 2'd1;
        window_write_reg <= s_reg_wr;
        window_row_reg   <= addr_row_reg;
        window_macro_reg <= addr_word_reg[5:3];
      end else begin
        window_reg <= (window_reg == 2'd1) ? 2'd2 : 2'd0;
      end
    end
  end

  // Environment. The first cycle is in reset. The instance sends the spy
  // only strobes of its own register group, one access at a time and none
  // while it is in reset. Event starts, advances, links, ids and the other
  // inputs are free, which includes starts closer than 60 cycles.
  always_comb begin
    if (!started) assume (!rst_n);
    assume (!(s_reg_wr && s_reg_rd));
    if (strobe) assume (rst_n && !open_reg && s_reg_addr[11:8] == 4'hC);
  end

  logic [Macros-1:0] window_ce;
  assign window_ce = Macros'(1) << window_macro_reg;

  always_comb begin
    if (started && rst_n) begin
      // Each owner uses the port one way only
      case (state)
        Idle: begin
          if (ram_read) assert (window_reg == 2'd1);
          if (ram_write) assert (window_reg == 2'd2 && window_write_reg);
        end
        CaptureArmed: begin
          assert (!ram_read);
          if (ram_write) assert (s_evt_valid);
        end
        Capturing, CaptureFinishing, Clearing: assert (!ram_read);
        PlayPreparing, Playing: assert (!ram_write);
        PlayArmed: begin
          assert (!ram_write);
          if (ram_read) assert (s_evt_valid);
        end
        default: ;
      endcase

      // The window reads the word's macro in the cycle after the strobe and
      // writes it back in the next, both while the spy is idle
      if (window_reg == 2'd1)
        assert (state == Idle && ram_read && ram_ce == window_ce && ram_addr == window_row_reg);
      if (window_reg == 2'd2 && window_write_reg)
        assert (state == Idle && ram_write && ram_ce == window_ce && ram_addr == window_row_reg);

      // A window access outside idle is refused
      if (open_reg && refused_reg && reg_ready) assert (reg_error);

      // A capture or playback never runs across an accepted start. A cut
      // capture goes on to clear its rows, a cut playback leaves the spy idle,
      // and from the start on every live word reaches the receivers until the
      // next start.
      if (cut_capture_reg) assert (state == CaptureFinishing);
      if (cut_play_reg) assert (state == Idle);
      if (cut_play || (live_after_cut_reg && !accept)) assert (live_valid);
    end
  end

endmodule

// Stand-in for the RAM wrapper: no storage and free read data, because only
// the port activity is judged
module brm_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);
endmodule
`default_nettype wire
