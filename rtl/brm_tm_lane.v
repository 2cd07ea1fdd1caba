`include "brm_defs.vh"

// Input lane of the time-multiplex distributor. We register the 21 links of
// one lane, track which object links are inside a packet, and register the
// header detection together with the beat, so the claim logic downstream
// starts from flops. A header is a beat with the marker on a link outside a
// packet. Its packet ends with TLAST or with the lane's 32-cycle frame, which
// starts at the first header the lane shows outside a frame, so a packet cut
// short or a word after a trailer cannot hide the link's next header. Headers
// that the distributor discards a cycle later open no packet and start no
// frame. For every slot we also keep the id of the lowest object link whose
// header names that slot, and the links whose headers name it.
module brm_tm_lane (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [     `BRM_N_LINKS*`BRM_DATA_W-1:0] s_tdata,
    input  wire [                 `BRM_N_LINKS-1:0] s_tvalid,
    input  wire [                 `BRM_N_LINKS-1:0] s_tlast,
    input  wire                                     s_drop,
    output wire [     `BRM_N_LINKS*`BRM_DATA_W-1:0] m_tdata,
    output wire [                 `BRM_N_LINKS-1:0] m_tvalid,
    output wire [                 `BRM_N_LINKS-1:0] m_tlast,
    output wire [                 `BRM_N_SLOTS-1:0] m_names,
    output wire [       `BRM_N_SLOTS*`BRM_ID_W-1:0] m_ids,
    output wire [`BRM_N_SLOTS*`BRM_N_OBJ_LINKS-1:0] m_hits,
    output wire                                     m_any_header
);

  localparam N_LINKS = `BRM_N_LINKS;
  localparam N_OBJ = `BRM_N_OBJ_LINKS;
  localparam N_SLOTS = `BRM_N_SLOTS;
  localparam DATA_W = `BRM_DATA_W;
  localparam ID_W = `BRM_ID_W;
  localparam SLOT_W = `BRM_SLOT_W;
  localparam [7:0] HDR_MARKER = `BRM_HDR_MARKER;
  localparam FRAME_W = 5;
  localparam integer FRAME_LAST_COUNT = `BRM_EVT_WINDOW - 1;
  localparam [FRAME_W-1:0] FRAME_LAST = FRAME_LAST_COUNT[FRAME_W-1:0];

  // Input register
  reg [N_LINKS*DATA_W-1:0] in_data_reg;
  reg [       N_LINKS-1:0] in_valid_reg;
  reg [       N_LINKS-1:0] in_last_reg;
  reg [         N_OBJ-1:0] open_reg;
  reg                      frame_reg;
  reg [       FRAME_W-1:0] frame_count_reg;
  reg [         N_OBJ-1:0] header_reg;
  reg                      frame_new_reg;

  always @(posedge clk) begin
    in_data_reg <= s_tdata;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= {N_LINKS{1'b0}};
      in_last_reg  <= {N_LINKS{1'b0}};
    end else begin
      in_valid_reg <= s_tvalid;
      in_last_reg  <= s_tlast;
    end
  end

  // Headers and packets. The beat a stage ahead of us is the one the slots
  // judge in this cycle, and when its lane is discarded (s_drop) we take back
  // the packets and the frame that its headers opened. The bypass lets the
  // link's next marker word, even in this cycle, be a header again.
  wire [N_OBJ-1:0] open_now = open_reg & ~(header_reg &{N_OBJ{s_drop}});
  wire frame_now = frame_reg & ~(frame_new_reg & s_drop);
  wire frame_end = frame_now & (frame_count_reg == FRAME_LAST);
  wire [N_OBJ-1:0] open_next;
  wire [N_OBJ-1:0] header;
  wire [N_OBJ*SLOT_W-1:0] header_slot;
  wire [N_OBJ*ID_W-1:0] header_id;

  genvar k;
  generate
    for (k = 0; k < N_OBJ; k = k + 1) begin : g_link
      // Reserved header bits are ignored
      /* verilator lint_off UNUSEDSIGNAL */
      wire [DATA_W-1:0] word = in_data_reg[k*DATA_W+:DATA_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign header[k] = in_valid_reg[k] & ~open_now[k] & (word[`BRM_HDR_MARK] == HDR_MARKER);
      assign open_next[k] = (open_now[k] | header[k]) & ~frame_end & ~(in_valid_reg[k] & in_last_reg[k]);
      assign header_slot[k*SLOT_W+:SLOT_W] = word[`BRM_HDR_SLOT];
      assign header_id[k*ID_W+:ID_W] = word[`BRM_HDR_ID];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg        <= {N_OBJ{1'b0}};
      header_reg      <= {N_OBJ{1'b0}};
      frame_reg       <= 1'b0;
      frame_new_reg   <= 1'b0;
      frame_count_reg <= {FRAME_W{1'b0}};
    end else begin
      open_reg      <= open_next;
      header_reg    <= header;
      frame_new_reg <= ~frame_now & (|header);
      if (frame_end) begin
        frame_reg       <= 1'b0;
        frame_count_reg <= {FRAME_W{1'b0}};
      end else if (frame_now) begin
        frame_count_reg <= frame_count_reg + 1'b1;
      end else if (|header) begin
        frame_reg       <= 1'b1;
        frame_count_reg <= {{(FRAME_W - 1) {1'b0}}, 1'b1};
      end else begin
        frame_reg <= 1'b0;
      end
    end
  end

  // Headers per slot, lowest link first
  reg [N_SLOTS-1:0] names_next;
  reg [N_SLOTS*ID_W-1:0] ids_next;
  reg [N_SLOTS*N_OBJ-1:0] hits_next;

  always @(*) begin : p_names
    integer             slot;
    integer             link;
    reg     [N_OBJ-1:0] hit;
    reg                 lower;
    names_next = {N_SLOTS{1'b0}};
    ids_next   = {N_SLOTS * ID_W{1'b0}};
    for (slot = 0; slot < N_SLOTS; slot = slot + 1) begin
      for (link = 0; link < N_OBJ; link = link + 1) begin
        hit[link] = header[link] & (header_slot[link*SLOT_W+:SLOT_W] == slot[SLOT_W-1:0]);
      end
      lower = 1'b0;
      for (link = 0; link < N_OBJ; link = link + 1) begin
        if (hit[link] && !lower) begin
          ids_next[slot*ID_W+:ID_W] = ids_next[slot*ID_W+:ID_W] | header_id[link*ID_W+:ID_W];
        end
        lower = lower | hit[link];
      end
      names_next[slot] = lower;
      hits_next[slot*N_OBJ+:N_OBJ] = hit;
    end
  end

  // Second register, beat and header detection
  reg [N_LINKS*DATA_W-1:0] data_reg;
  reg [       N_LINKS-1:0] valid_reg;
  reg [       N_LINKS-1:0] last_reg;
  reg [       N_SLOTS-1:0] names_reg;
  reg [  N_SLOTS*ID_W-1:0] ids_reg;
  reg [ N_SLOTS*N_OBJ-1:0] hits_reg;
  reg                      any_header_reg;

  always @(posedge clk) begin
    data_reg <= in_data_reg;
    ids_reg  <= ids_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {N_LINKS{1'b0}};
      last_reg       <= {N_LINKS{1'b0}};
      names_reg      <= {N_SLOTS{1'b0}};
      hits_reg       <= {N_SLOTS * N_OBJ{1'b0}};
      any_header_reg <= 1'b0;
    end else begin
      valid_reg      <= in_valid_reg;
      last_reg       <= in_last_reg;
      names_reg      <= names_next;
      hits_reg       <= hits_next;
      any_header_reg <= |header;
    end
  end

  assign m_tdata      = data_reg;
  assign m_tvalid     = valid_reg;
  assign m_tlast      = last_reg;
  assign m_names      = names_reg;
  assign m_ids        = ids_reg;
  assign m_hits       = hits_reg;
  assign m_any_header = any_header_reg;

endmodule
