`include "brm_defs.vh"

// Spy and playback memory of one instance. A capture writes the beats of the
// next event on every link into one row per cycle from T0, and a playback
// replaces the links of the next N events with the stored rows and counts the
// live beats it drops. Rows 1 to 7 are also held in flops while a playback is
// armed, because a late start needs its own row in the start cycle. While the
// spy is idle, the register bus reaches one 32-bit word at a time by
// read-modify-write, since the macro has no write mask.
module brm_spy #(
    // Fewer links only for layout at reduced size
    parameter N_LINKS = `BRM_N_LINKS
) (
    input wire clk,
    input wire rst_n,

    // Event start
    input wire                     s_evt_valid,
    input wire [    `BRM_ID_W-1:0] s_evt_id,
    input wire [`BRM_OFFSET_W-1:0] s_evt_offset,
    input wire [`BRM_OFFSET_W-1:0] s_evt_advance,

    // Live links
    input wire [(N_LINKS-1)*`BRM_DATA_W-1:0] s_axis_obj_tdata,
    input wire [                N_LINKS-2:0] s_axis_obj_tvalid,
    input wire [                N_LINKS-2:0] s_axis_obj_tlast,
    input wire [            `BRM_DATA_W-1:0] s_axis_vtx_tdata,
    input wire                               s_axis_vtx_tvalid,
    input wire                               s_axis_vtx_tlast,

    // Links to the receivers
    output wire [(N_LINKS-1)*`BRM_DATA_W-1:0] m_axis_obj_tdata,
    output wire [                N_LINKS-2:0] m_axis_obj_tvalid,
    output wire [                N_LINKS-2:0] m_axis_obj_tlast,
    output wire [            `BRM_DATA_W-1:0] m_axis_vtx_tdata,
    output wire                               m_axis_vtx_tvalid,
    output wire                               m_axis_vtx_tlast,

    // Header id check and playback flag
    input  wire [`BRM_ID_W-1:0] rx_id,
    output wire [`BRM_ID_W-1:0] m_rx_id,
    input  wire                 out_start,
    output wire                 m_out_playback,

    // Register bus, spy group only
    input  wire                       s_reg_wr,
    input  wire                       s_reg_rd,
    /* verilator lint_off UNUSEDSIGNAL */
    // The instance decodes the group from bits 11:8
    input  wire [`BRM_REG_ADDR_W-1:0] s_reg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               31:0] s_reg_wdata,
    input  wire [                3:0] s_reg_strb,
    output wire [               31:0] m_reg_rdata,
    output wire                       m_reg_ready,
    output wire                       m_reg_error,
    input  wire                       cnt_clear
);

  localparam N_OBJ = N_LINKS - 1;
  localparam DATA_W = `BRM_DATA_W;
  localparam ID_W = `BRM_ID_W;
  localparam OFFSET_W = `BRM_OFFSET_W;

  // Memory shape. The link words come first, then one word of TVALID and one
  // of TLAST bits, and the row takes as many macros as these fill.
  localparam MACRO_W = 256;
  localparam MACRO_WORDS = MACRO_W / 32;
  localparam VALID_WORD = N_LINKS * DATA_W / 32;
  localparam LAST_WORD = VALID_WORD + 1;
  localparam N_MACROS = LAST_WORD / MACRO_WORDS + 1;
  localparam ROW_W = N_MACROS * MACRO_W;
  localparam ROWS = 64;
  localparam ROW_A = 6;
  localparam integer ROW_WORDS = N_MACROS * MACRO_WORDS;
  localparam [5:0] MEM_WORDS = ROW_WORDS[5:0];
  localparam VALID_LSB = 32 * VALID_WORD;
  localparam LAST_LSB = 32 * LAST_WORD;
  localparam [ROW_A-1:0] LAST_ROW = `BRM_EVENT_PERIOD - 1;
  localparam [ROW_A-1:0] LAST_CLEAR_ROW = 6'd63;
  localparam N_START_ROWS = 1 << OFFSET_W;
  localparam [ROW_A-1:0] LAST_START_ROW = N_START_ROWS - 1;

  // Start acceptance, the same T0 spacing rule as the event sequencer
  localparam AGE_W = 7;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_PERIOD = `BRM_EVENT_PERIOD;
  localparam [AGE_W-1:0] MAX_SHIFT = (1 << OFFSET_W) - 1;
  localparam N_REACHED = (2 << OFFSET_W) - 1;
  localparam [AGE_W-1:0] AGE_REACHED_LOW = AGE_PERIOD - MAX_SHIFT;

  // States, also read back in SPY_STATUS
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_CAP_ARMED = 3'd1;
  localparam [STATE_W-1:0] ST_CAPTURE = 3'd2;
  localparam [STATE_W-1:0] ST_CAP_FILL = 3'd3;
  localparam [STATE_W-1:0] ST_PLAY_PREP = 3'd4;
  localparam [STATE_W-1:0] ST_PLAY_ARMED = 3'd5;
  localparam [STATE_W-1:0] ST_PLAY = 3'd6;
  localparam [STATE_W-1:0] ST_CLEAR = 3'd7;

  // Register words
  localparam [5:0] WORD_CTRL = 6'd0;
  localparam [5:0] WORD_STATUS = 6'd1;
  localparam [5:0] WORD_RECORDED_ID = 6'd2;
  localparam [5:0] WORD_PLAY_LEFT = 6'd3;
  localparam [5:0] WORD_DISCARDED = 6'd4;
  localparam [5:0] WORD_ADDR = 6'd5;
  localparam [5:0] WORD_DATA = 6'd6;

  // SPY_CTRL commands, exactly one bit per write
  localparam [3:0] CMD_CAPTURE = 4'b0001;
  localparam [3:0] CMD_PLAY = 4'b0010;
  localparam [3:0] CMD_CLEAR = 4'b0100;
  localparam [3:0] CMD_STOP = 4'b1000;
  localparam COUNT_W = 8;
  localparam COUNT_LSB = 16;
  localparam DONE_BIT = 8;

  // Memory window access
  localparam [1:0] ACC_IDLE = 2'd0;
  localparam [1:0] ACC_READ = 2'd1;
  localparam [1:0] ACC_MERGE = 2'd2;
  localparam [1:0] ACC_PLAY = 2'd3;

  // Live links as one vector, the vertex link last
  wire [N_LINKS*DATA_W-1:0] live_tdata = {s_axis_vtx_tdata, s_axis_obj_tdata};
  wire [       N_LINKS-1:0] live_tvalid = {s_axis_vtx_tvalid, s_axis_obj_tvalid};
  wire [       N_LINKS-1:0] live_tlast = {s_axis_vtx_tlast, s_axis_obj_tlast};

  // Event starts
  reg  [         AGE_W-1:0] age_reg;
  reg  [         AGE_W-1:0] age_next;
  reg  [     N_REACHED-1:0] age_reached_reg;
  reg  [     N_REACHED-1:0] age_reached_next;
  wire [        OFFSET_W:0] reached_index = {1'b0, s_evt_offset} + {1'b0, ~s_evt_advance};
  wire [       N_REACHED:0] reached_table = {1'b0, age_reached_reg};
  wire                      accept = s_evt_valid && reached_table[reached_index];

  always @* begin
    if (accept) begin
      age_next = {{(AGE_W - OFFSET_W) {1'b0}}, s_evt_offset} + 1'b1;
    end else if (age_reg != AGE_MAX) begin
      age_next = age_reg + 1'b1;
    end else begin
      age_next = age_reg;
    end
  end

  always @* begin
    if (accept) begin
      age_reached_next = {N_REACHED{1'b0}};
    end else begin
      age_reached_next = {age_reached_reg[N_REACHED-2:0], age_reg >= AGE_REACHED_LOW - 1'b1};
    end
  end

  // Control registers
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [COUNT_W-1:0] left_reg;
  reg [COUNT_W-1:0] left_next;
  reg done_reg;
  reg done_next;
  reg [ROW_A-1:0] fill_row_reg;
  reg [ROW_A-1:0] fill_row_next;
  reg [OFFSET_W-1:0] offset_reg;
  reg [ID_W-1:0] recorded_id_reg;
  reg [5:0] addr_word_reg;
  reg [ROW_A-1:0] addr_row_reg;
  reg [1:0] acc_reg;
  reg acc_write_reg;
  reg resp_valid_reg;
  reg resp_error_reg;
  reg [31:0] resp_rdata_reg;

  wire spy_idle = (state_reg == ST_IDLE);

  // Register bus decode
  wire [5:0] reg_word = s_reg_addr[7:2];
  wire reg_access = s_reg_wr || s_reg_rd;
  wire [31:0] byte_mask = {
    {8{s_reg_strb[3]}}, {8{s_reg_strb[2]}}, {8{s_reg_strb[1]}}, {8{s_reg_strb[0]}}
  };
  wire [31:0] write_bytes = s_reg_wdata & byte_mask;
  wire [3:0] command = write_bytes[3:0];
  wire [COUNT_W-1:0] command_count = write_bytes[COUNT_LSB+:COUNT_W];
  wire ctrl_write = s_reg_wr && (reg_word == WORD_CTRL);
  wire start_capture = ctrl_write && spy_idle && (command == CMD_CAPTURE);
  wire                    start_play = ctrl_write && spy_idle && (command == CMD_PLAY) &&
      (command_count != {COUNT_W{1'b0}});
  wire start_clear = ctrl_write && spy_idle && (command == CMD_CLEAR);
  wire stop = ctrl_write && (command == CMD_STOP);
  wire ctrl_refused = ctrl_write && (command != 4'd0) && !stop && !start_capture && !start_play &&
      !start_clear;
  wire id_write = s_reg_wr && (reg_word == WORD_RECORDED_ID);
  wire data_access = reg_access && (reg_word == WORD_DATA);
  wire data_ok = spy_idle && (addr_word_reg < MEM_WORDS);
  wire reg_error = (reg_access && (reg_word > WORD_DATA)) || ctrl_refused ||
      (id_write && !spy_idle) || (data_access && !data_ok);

  // Playback data path
  wire play_start = accept && (state_reg == ST_PLAY_ARMED);
  wire capture_start = accept && (state_reg == ST_CAP_ARMED);
  wire replacing = play_start || ((state_reg == ST_PLAY) && !accept);
  wire prep_last = (state_reg == ST_PLAY_PREP) && (fill_row_reg == {ROW_A{1'b0}});

  // Next state
  always @* begin
    state_next    = state_reg;
    left_next     = left_reg;
    done_next     = done_reg;
    fill_row_next = fill_row_reg;

    case (state_reg)
      ST_IDLE: begin
        if (start_capture) begin
          state_next = ST_CAP_ARMED;
          done_next  = 1'b0;
        end else if (start_play) begin
          state_next    = ST_PLAY_PREP;
          left_next     = command_count;
          done_next     = 1'b0;
          fill_row_next = {{(ROW_A - 1) {1'b0}}, 1'b1};
        end else if (start_clear) begin
          state_next    = ST_CLEAR;
          fill_row_next = {ROW_A{1'b0}};
          done_next     = 1'b0;
        end
      end

      ST_CAP_ARMED: begin
        if (accept) begin
          state_next = ST_CAPTURE;
        end else if (stop) begin
          state_next = ST_IDLE;
        end
      end

      // An early start ends the capture, and its row is the first one emptied
      ST_CAPTURE: begin
        if (accept) begin
          state_next    = ST_CAP_FILL;
          fill_row_next = age_reg[ROW_A-1:0];
        end else if (age_reg[ROW_A-1:0] == LAST_ROW) begin
          fill_row_next = {ROW_A{1'b0}};
          if (offset_reg == {OFFSET_W{1'b0}}) begin
            state_next = ST_IDLE;
            done_next  = 1'b1;
          end else begin
            state_next = ST_CAP_FILL;
          end
        end
      end

      // Rows ahead of a late event start hold no beat, and after an early
      // end the rows up to 59 do not either. Rows 60 to 63 stay software's.
      ST_CAP_FILL: begin
        fill_row_next = (fill_row_reg == LAST_ROW) ? {ROW_A{1'b0}} : fill_row_reg + 1'b1;
        if (fill_row_next == {{(ROW_A - OFFSET_W) {1'b0}}, offset_reg}) begin
          state_next = ST_IDLE;
          done_next  = 1'b1;
        end
      end

      // Rows 1 to 7 into the start rows, then row 0 onto the macro outputs.
      // The PLAY write is answered only after this, so no STOP can arrive.
      ST_PLAY_PREP: begin
        fill_row_next = (fill_row_reg == LAST_START_ROW) ? {ROW_A{1'b0}} : fill_row_reg + 1'b1;
        if (prep_last) begin
          state_next = ST_PLAY_ARMED;
        end
      end

      ST_PLAY_ARMED: begin
        if (accept) begin
          state_next = ST_PLAY;
          left_next  = stop ? {COUNT_W{1'b0}} : left_reg - 1'b1;
        end else if (stop) begin
          state_next = ST_IDLE;
          left_next  = {COUNT_W{1'b0}};
        end
      end

      ST_PLAY: begin
        if (stop) begin
          left_next = {COUNT_W{1'b0}};
        end
        if (accept) begin
          state_next = ST_IDLE;
          done_next  = 1'b1;
        end else if (age_reg[ROW_A-1:0] == LAST_ROW) begin
          if (left_next == {COUNT_W{1'b0}}) begin
            state_next = ST_IDLE;
            done_next  = 1'b1;
          end else begin
            state_next = ST_PLAY_ARMED;
          end
        end
      end

      // Clear
      default: begin
        fill_row_next = fill_row_reg + 1'b1;
        if (fill_row_reg == LAST_CLEAR_ROW) begin
          state_next = ST_IDLE;
          done_next  = 1'b1;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg         <= AGE_MAX;
      age_reached_reg <= {N_REACHED{1'b1}};
      state_reg       <= ST_IDLE;
      left_reg        <= {COUNT_W{1'b0}};
      done_reg        <= 1'b0;
      fill_row_reg    <= {ROW_A{1'b0}};
      offset_reg      <= {OFFSET_W{1'b0}};
    end else begin
      age_reg         <= age_next;
      age_reached_reg <= age_reached_next;
      state_reg       <= state_next;
      left_reg        <= left_next;
      done_reg        <= done_next;
      fill_row_reg    <= fill_row_next;
      if (capture_start) begin
        offset_reg <= s_evt_offset;
      end
    end
  end

  // Recorded id and the memory address
  always @(posedge clk) begin
    if (!rst_n) begin
      recorded_id_reg <= {ID_W{1'b0}};
      addr_word_reg   <= 6'd0;
      addr_row_reg    <= {ROW_A{1'b0}};
    end else begin
      if (capture_start) begin
        recorded_id_reg <= s_evt_id;
      end else if (id_write && spy_idle) begin
        recorded_id_reg <= (recorded_id_reg & ~byte_mask) | write_bytes;
      end
      if (s_reg_wr && (reg_word == WORD_ADDR)) begin
        if (s_reg_strb[0]) begin
          addr_word_reg <= s_reg_wdata[5:0];
        end
        if (s_reg_strb[1]) begin
          addr_row_reg <= s_reg_wdata[8+:ROW_A];
        end
      end
    end
  end

  // Macros
  wire [ROW_W-1:0] ram_rdata;
  reg [ROW_W-1:0] capture_row;
  reg [ROW_W-1:0] ram_wdata;
  reg [N_MACROS-1:0] ram_ce;
  reg ram_we;
  reg [ROW_A-1:0] ram_addr;
  wire [2:0] acc_macro = addr_word_reg[5:3];
  wire [2:0] acc_lane = addr_word_reg[2:0];
  wire acc_read = (acc_reg == ACC_READ);
  wire acc_write = (acc_reg == ACC_MERGE) && acc_write_reg;
  wire capture_write = capture_start || ((state_reg == ST_CAPTURE) && !accept);
  wire zero_write = (state_reg == ST_CAP_FILL) || (state_reg == ST_CLEAR);
  wire play_read = play_start || (state_reg == ST_PLAY) || (state_reg == ST_PLAY_PREP);
  wire [ROW_A-1:0] play_row = play_start ? {3'd0, s_evt_offset} : age_reg[ROW_A-1:0];
  wire [ROW_A-1:0] capture_addr = capture_start ? {3'd0, s_evt_offset} : age_reg[ROW_A-1:0];
  wire [31:0] acc_word;
  wire [MACRO_W-1:0] acc_macro_rdata;

  always @* begin : capture_pack
    integer link;

    capture_row = {ROW_W{1'b0}};
    for (link = 0; link < N_LINKS; link = link + 1) begin
      capture_row[DATA_W*link+:DATA_W] = live_tdata[DATA_W*link+:DATA_W] &
          {DATA_W{live_tvalid[link]}};
      capture_row[VALID_LSB+link] = live_tvalid[link];
      capture_row[LAST_LSB+link] = live_tvalid[link] & live_tlast[link];
    end
  end

  assign acc_macro_rdata = ram_rdata[{acc_macro, 8'd0}+:MACRO_W];
  assign acc_word = acc_macro_rdata[{acc_lane, 5'd0}+:32];

  // Only one of the sources is active in a cycle, so the port is never shared
  always @* begin : port_select
    integer index;

    ram_we = capture_write || zero_write || acc_write;
    for (index = 0; index < N_MACROS; index = index + 1) begin
      ram_ce[index] = capture_write || zero_write || play_read ||
          ((acc_read || acc_write) && (acc_macro == index[2:0]));
    end

    if (capture_write) begin
      ram_addr = capture_addr;
    end else if (zero_write || (state_reg == ST_PLAY_PREP)) begin
      ram_addr = fill_row_reg;
    end else if (play_read) begin
      ram_addr = (play_row == LAST_ROW) ? {ROW_A{1'b0}} : play_row + 1'b1;
    end else begin
      ram_addr = addr_row_reg;
    end

    if (capture_write) begin
      ram_wdata = capture_row;
    end else if (zero_write) begin
      ram_wdata = {ROW_W{1'b0}};
    end else begin
      ram_wdata = ram_rdata;
      ram_wdata[{acc_macro, acc_lane, 5'd0}+:32] = (acc_word & ~byte_mask) | write_bytes;
    end
  end

  genvar macro;
  generate
    for (macro = 0; macro < N_MACROS; macro = macro + 1) begin : g_macro
      brm_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(MACRO_W)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce[macro]),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata[macro*MACRO_W+:MACRO_W]),
          .rdata(ram_rdata[macro*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

  // Row on the macro outputs
  wire [N_LINKS*DATA_W-1:0] ram_tdata = ram_rdata[N_LINKS*DATA_W-1:0];
  wire [N_LINKS-1:0] ram_tvalid = ram_rdata[VALID_LSB+:N_LINKS];
  wire [N_LINKS-1:0] ram_tlast = ram_rdata[LAST_LSB+:N_LINKS];

  // Start rows. Row 0 stays on the macro outputs while armed, and rows 1 to 7
  // are loaded in the cycle after their read during the preparation.
  reg load_valid_reg;
  reg [ROW_A-1:0] load_row_reg;
  wire [(N_START_ROWS-1)*N_LINKS*DATA_W-1:0] start_tdata;
  wire [(N_START_ROWS-1)*N_LINKS-1:0] start_tvalid;
  wire [(N_START_ROWS-1)*N_LINKS-1:0] start_tlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg <= 1'b0;
      load_row_reg   <= {ROW_A{1'b0}};
    end else begin
      load_valid_reg <= (state_reg == ST_PLAY_PREP) && !prep_last;
      load_row_reg   <= fill_row_reg;
    end
  end

  genvar start_row;
  generate
    for (start_row = 1; start_row < N_START_ROWS; start_row = start_row + 1) begin : g_start_row
      localparam [ROW_A-1:0] ROW = start_row;

      reg [N_LINKS*DATA_W-1:0] tdata_reg;
      reg [N_LINKS-1:0] tvalid_reg;
      reg [N_LINKS-1:0] tlast_reg;

      always @(posedge clk) begin
        if (load_valid_reg && (load_row_reg == ROW)) begin
          tdata_reg  <= ram_tdata;
          tvalid_reg <= ram_tvalid;
          tlast_reg  <= ram_tlast;
        end
      end

      assign start_tdata[(start_row-1)*N_LINKS*DATA_W+:N_LINKS*DATA_W] = tdata_reg;
      assign start_tvalid[(start_row-1)*N_LINKS+:N_LINKS] = tvalid_reg;
      assign start_tlast[(start_row-1)*N_LINKS+:N_LINKS] = tlast_reg;
    end
  endgenerate

  // Links to the receivers
  reg [N_LINKS*DATA_W-1:0] play_tdata;
  reg [N_LINKS-1:0] play_tvalid;
  reg [N_LINKS-1:0] play_tlast;
  reg [N_LINKS*DATA_W-1:0] link_tdata;
  reg [N_LINKS-1:0] link_tvalid;
  reg [N_LINKS-1:0] link_tlast;

  always @* begin : play_select
    integer row;

    play_tdata  = ram_tdata;
    play_tvalid = ram_tvalid;
    play_tlast  = ram_tlast;
    for (row = 1; row < N_START_ROWS; row = row + 1) begin
      if (play_start && (s_evt_offset == row[OFFSET_W-1:0])) begin
        play_tdata  = start_tdata[(row-1)*N_LINKS*DATA_W+:N_LINKS*DATA_W];
        play_tvalid = start_tvalid[(row-1)*N_LINKS+:N_LINKS];
        play_tlast  = start_tlast[(row-1)*N_LINKS+:N_LINKS];
      end
    end

    if (replacing) begin
      link_tdata  = play_tdata;
      link_tvalid = play_tvalid;
      link_tlast  = play_tlast;
    end else begin
      link_tdata  = live_tdata;
      link_tvalid = live_tvalid;
      link_tlast  = live_tlast;
    end
  end

  assign m_axis_obj_tdata  = link_tdata[N_OBJ*DATA_W-1:0];
  assign m_axis_obj_tvalid = link_tvalid[N_OBJ-1:0];
  assign m_axis_obj_tlast  = link_tlast[N_OBJ-1:0];
  assign m_axis_vtx_tdata  = link_tdata[N_LINKS*DATA_W-1:N_OBJ*DATA_W];
  assign m_axis_vtx_tvalid = link_tvalid[N_LINKS-1];
  assign m_axis_vtx_tlast  = link_tlast[N_LINKS-1];

  // Dropped live beats, counted a cycle late
  localparam BEATS_W = $clog2(N_LINKS + 1);

  reg  [BEATS_W-1:0] discard_add_reg;
  reg  [BEATS_W-1:0] live_beats;
  wire [       31:0] discarded_count;

  always @* begin : beat_count
    integer link;

    live_beats = {BEATS_W{1'b0}};
    for (link = 0; link < N_LINKS; link = link + 1) begin
      live_beats = live_beats + {{(BEATS_W - 1) {1'b0}}, live_tvalid[link]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_add_reg <= {BEATS_W{1'b0}};
    end else begin
      discard_add_reg <= replacing ? live_beats : {BEATS_W{1'b0}};
    end
  end

  brm_counter #(
      .ADD_W(BEATS_W)
  ) u_discarded (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cnt_clear),
      .add  (discard_add_reg),
      .count(discarded_count)
  );

  // Played flag per event in flight, pushed at the start and popped at output
  localparam FLAG_DEPTH = `BRM_N_CTX;
  localparam FLAG_A = `BRM_CTX_W;

  reg [FLAG_DEPTH-1:0] played_reg;
  reg [    FLAG_A-1:0] push_ptr_reg;
  reg [    FLAG_A-1:0] pop_ptr_reg;
  reg                  play_event_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_ptr_reg   <= {FLAG_A{1'b0}};
      pop_ptr_reg    <= {FLAG_A{1'b0}};
      play_event_reg <= 1'b0;
    end else begin
      if (accept) begin
        push_ptr_reg   <= push_ptr_reg + 1'b1;
        play_event_reg <= play_start;
      end
      if (out_start) begin
        pop_ptr_reg <= pop_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      played_reg[push_ptr_reg] <= play_start;
    end
  end

  // Played headers carry the recorded id, and the output keeps the live one.
  // The flag of the oldest event in flight is shown before its output start,
  // because the pipelines register it a cycle ahead of our copy of the start.
  assign m_rx_id        = play_event_reg ? recorded_id_reg : rx_id;
  assign m_out_playback = (push_ptr_reg != pop_ptr_reg) && played_reg[pop_ptr_reg];

  // Register access
  reg [31:0] reg_rdata;

  always @* begin
    case (reg_word)
      WORD_STATUS: begin
        reg_rdata = 32'd0;
        reg_rdata[STATE_W-1:0] = state_reg;
        reg_rdata[DONE_BIT] = done_reg;
      end
      WORD_RECORDED_ID: reg_rdata = recorded_id_reg;
      WORD_PLAY_LEFT:   reg_rdata = {{(32 - COUNT_W) {1'b0}}, left_reg};
      WORD_DISCARDED:   reg_rdata = discarded_count;
      WORD_ADDR:        reg_rdata = {18'd0, addr_row_reg, 2'd0, addr_word_reg};
      default:          reg_rdata = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg        <= ACC_IDLE;
      acc_write_reg  <= 1'b0;
      resp_valid_reg <= 1'b0;
      resp_error_reg <= 1'b0;
      resp_rdata_reg <= 32'd0;
    end else begin
      resp_valid_reg <= 1'b0;
      resp_error_reg <= 1'b0;
      case (acc_reg)
        ACC_IDLE: begin
          if (data_access && data_ok) begin
            acc_reg       <= ACC_READ;
            acc_write_reg <= s_reg_wr;
          end else if (start_play) begin
            acc_reg <= ACC_PLAY;
          end else if (reg_access) begin
            resp_valid_reg <= 1'b1;
            resp_error_reg <= reg_error;
            resp_rdata_reg <= (s_reg_rd && !reg_error) ? reg_rdata : 32'd0;
          end
        end
        ACC_READ: acc_reg <= ACC_MERGE;
        ACC_PLAY: begin
          if (prep_last) begin
            acc_reg        <= ACC_IDLE;
            resp_valid_reg <= 1'b1;
            resp_rdata_reg <= 32'd0;
          end
        end
        default: begin
          acc_reg        <= ACC_IDLE;
          resp_valid_reg <= 1'b1;
          resp_rdata_reg <= acc_write_reg ? 32'd0 : acc_word;
        end
      endcase
    end
  end

  assign m_reg_rdata = resp_rdata_reg;
  assign m_reg_ready = resp_valid_reg;
  assign m_reg_error = resp_error_reg;

endmodule
