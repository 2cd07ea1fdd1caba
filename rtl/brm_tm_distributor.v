`include "brm_defs.vh"

// Chip-level time-multiplex distributor. Six input lanes register their links
// and detect headers, six slots run their event grids and claim lanes, and a
// crossbar steers each claimed lane to the instance of its slot for the event
// window. Words of a lane that no slot holds are discarded and counted, and a
// header on such a lane that cannot claim its slot is a time-multiplex error
// and opens no packet.
module brm_tm_distributor (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire [`BRM_N_LANES*`BRM_N_LINKS*`BRM_DATA_W-1:0] s_axis_link_tdata,
    input  wire [            `BRM_N_LANES*`BRM_N_LINKS-1:0] s_axis_link_tvalid,
    input  wire [            `BRM_N_LANES*`BRM_N_LINKS-1:0] s_axis_link_tlast,
    output wire [            `BRM_N_LANES*`BRM_N_LINKS-1:0] s_axis_link_tready,
    output wire [ `BRM_N_INST*`BRM_N_LINKS*`BRM_DATA_W-1:0] m_link_tdata,
    output wire [             `BRM_N_INST*`BRM_N_LINKS-1:0] m_link_tvalid,
    output wire [             `BRM_N_INST*`BRM_N_LINKS-1:0] m_link_tlast,
    output wire [                         `BRM_N_SLOTS-1:0] m_evt_valid,
    output wire [               `BRM_N_SLOTS*`BRM_ID_W-1:0] m_evt_id,
    output wire [           `BRM_N_SLOTS*`BRM_OFFSET_W-1:0] m_evt_offset,
    output wire [           `BRM_N_SLOTS*`BRM_OFFSET_W-1:0] m_evt_advance,
    output wire [                         `BRM_N_SLOTS-1:0] m_sched_valid,
    output wire [               `BRM_N_SLOTS*`BRM_ID_W-1:0] m_sched_id,
    output wire [           `BRM_N_SLOTS*`BRM_OFFSET_W-1:0] m_sched_offset,
    output wire                                             ev_tm_error,
    output wire [                                      6:0] ev_discard_cnt
);

  localparam N_LANES = `BRM_N_LANES;
  localparam N_SLOTS = `BRM_N_SLOTS;
  localparam N_LINKS = `BRM_N_LINKS;
  localparam N_OBJ = `BRM_N_OBJ_LINKS;
  localparam DATA_W = `BRM_DATA_W;
  localparam ID_W = `BRM_ID_W;
  localparam LANE_W = N_LINKS * DATA_W;
  localparam LANE_CNT_W = 5;
  localparam DISCARD_W = 7;
  localparam HOLD_W = 3;
  localparam integer HOLD_LEN = `BRM_HDR_WINDOW - 1;
  localparam [HOLD_W-1:0] HOLD_CYCLES = HOLD_LEN[HOLD_W-1:0];

  // Ready follows the reset, so no beat is accepted while the logic is in reset
  assign s_axis_link_tready = {N_LANES * N_LINKS{rst_n}};

  // Input lanes
  wire [N_LANES*LANE_W-1:0] lane_data;
  wire [N_LANES*N_LINKS-1:0] lane_valid;
  wire [N_LANES*N_LINKS-1:0] lane_last;
  wire [N_LANES*N_SLOTS-1:0] lane_names;
  wire [N_LANES*N_SLOTS*ID_W-1:0] lane_ids;
  wire [N_LANES*N_SLOTS*N_OBJ-1:0] lane_hits;
  wire [N_LANES-1:0] lane_any_header;
  wire [N_LANES-1:0] lane_drop;

  genvar l;
  genvar s;
  generate
    for (l = 0; l < N_LANES; l = l + 1) begin : g_lane
      brm_tm_lane u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_tdata     (s_axis_link_tdata[l*LANE_W+:LANE_W]),
          .s_tvalid    (s_axis_link_tvalid[l*N_LINKS+:N_LINKS]),
          .s_tlast     (s_axis_link_tlast[l*N_LINKS+:N_LINKS]),
          .s_drop      (lane_drop[l]),
          .m_tdata     (lane_data[l*LANE_W+:LANE_W]),
          .m_tvalid    (lane_valid[l*N_LINKS+:N_LINKS]),
          .m_tlast     (lane_last[l*N_LINKS+:N_LINKS]),
          .m_names     (lane_names[l*N_SLOTS+:N_SLOTS]),
          .m_ids       (lane_ids[l*N_SLOTS*ID_W+:N_SLOTS*ID_W]),
          .m_hits      (lane_hits[l*N_SLOTS*N_OBJ+:N_SLOTS*N_OBJ]),
          .m_any_header(lane_any_header[l])
      );
    end
  endgenerate

  // Lane and slot cross terms
  wire [N_SLOTS*N_LANES-1:0] eligible;
  wire [N_SLOTS*N_LANES-1:0] grant;
  wire [N_SLOTS*N_LANES-1:0] owner;
  reg [N_LANES-1:0] busy;
  reg [N_LANES-1:0] granted;
  reg [N_SLOTS*N_LANES-1:0] request;
  reg [N_SLOTS*N_LANES*ID_W-1:0] slot_lane_id;
  reg [N_SLOTS*N_LANES*N_OBJ-1:0] slot_lane_hits;
  reg [N_SLOTS-1:0] named;
  reg [N_SLOTS-1:0] offgrid;

  // Lanes held by a slot
  always @(*) begin : p_busy
    integer lane;
    integer slot;
    busy    = {N_LANES{1'b0}};
    granted = {N_LANES{1'b0}};
    for (slot = 0; slot < N_SLOTS; slot = slot + 1) begin
      for (lane = 0; lane < N_LANES; lane = lane + 1) begin
        busy[lane]    = busy[lane] | owner[slot*N_LANES+lane];
        granted[lane] = granted[lane] | grant[slot*N_LANES+lane];
      end
    end
  end

  // Headers on a lane that neither carries an event nor claims a slot are
  // discarded, and their lane takes back the packets they opened
  assign lane_drop = ~busy & ~granted;

  // A lane that names two claimable slots in one cycle asks only for the lower
  always @(*) begin : p_request
    integer lane;
    integer slot;
    reg lower;
    named = {N_SLOTS{1'b0}};
    for (lane = 0; lane < N_LANES; lane = lane + 1) begin
      lower = busy[lane];
      for (slot = 0; slot < N_SLOTS; slot = slot + 1) begin
        request[slot*N_LANES+lane] = lane_names[lane*N_SLOTS+slot] &
            eligible[slot*N_LANES+lane] & ~lower;
        lower = lower | (lane_names[lane*N_SLOTS+slot] & eligible[slot*N_LANES+lane]);
        slot_lane_id[(slot*N_LANES+lane)*ID_W+:ID_W] = lane_ids[(lane*N_SLOTS+slot)*ID_W+:ID_W];
        slot_lane_hits[(slot*N_LANES+lane)*N_OBJ+:N_OBJ] = lane_hits[(lane*N_SLOTS+slot)*N_OBJ+:N_OBJ];
        named[slot] = named[slot] | lane_names[lane*N_SLOTS+slot];
      end
    end
  end

  // Headers on idle lanes that claimed nothing
  always @(*) begin : p_offgrid
    integer lane;
    integer slot;
    offgrid = {N_SLOTS{1'b0}};
    for (slot = 0; slot < N_SLOTS; slot = slot + 1) begin
      for (lane = 0; lane < N_LANES; lane = lane + 1) begin
        offgrid[slot] = offgrid[slot] |
            (lane_names[lane*N_SLOTS+slot] & ~busy[lane] & ~granted[lane]);
      end
    end
  end

  // The quiet time after reset starts once the pipeline holds beats that
  // arrived after the reset, so it is measured at the input ports.
  reg [1:0] primed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      primed_reg <= 2'b00;
    end else begin
      primed_reg <= {primed_reg[0], 1'b1};
    end
  end

  // Slots
  wire [N_SLOTS-1:0] evt_valid;
  wire [N_SLOTS*ID_W-1:0] evt_id;
  wire [N_SLOTS*`BRM_OFFSET_W-1:0] evt_offset;
  wire [N_SLOTS*`BRM_OFFSET_W-1:0] evt_advance;

  generate
    for (s = 0; s < N_SLOTS; s = s + 1) begin : g_slot
      brm_tm_slot u_slot (
          .clk          (clk),
          .rst_n        (rst_n),
          .m_eligible   (eligible[s*N_LANES+:N_LANES]),
          .s_request    (request[s*N_LANES+:N_LANES]),
          .s_lane_id    (slot_lane_id[s*N_LANES*ID_W+:N_LANES*ID_W]),
          .s_lane_hits  (slot_lane_hits[s*N_LANES*N_OBJ+:N_LANES*N_OBJ]),
          .s_primed     (primed_reg[1]),
          .s_named      (named[s]),
          .s_offgrid    (offgrid[s]),
          .m_grant      (grant[s*N_LANES+:N_LANES]),
          .m_owner      (owner[s*N_LANES+:N_LANES]),
          .m_evt_valid  (evt_valid[s]),
          .m_evt_id     (evt_id[s*ID_W+:ID_W]),
          .m_evt_offset (evt_offset[s*`BRM_OFFSET_W+:`BRM_OFFSET_W]),
          .m_evt_advance(evt_advance[s*`BRM_OFFSET_W+:`BRM_OFFSET_W])
      );
    end
  endgenerate

  assign m_evt_valid    = evt_valid;
  assign m_evt_id       = evt_id;
  assign m_evt_offset   = evt_offset;
  assign m_sched_valid  = evt_valid;
  assign m_sched_id     = evt_id;
  assign m_sched_offset = evt_offset;
  assign m_evt_advance  = evt_advance;

  // Steering crossbar
  reg [ N_SLOTS*LANE_W-1:0] out_data_next;
  reg [N_SLOTS*N_LINKS-1:0] out_valid_next;
  reg [N_SLOTS*N_LINKS-1:0] out_last_next;

  always @(*) begin : p_steer
    integer lane;
    integer slot;
    reg steer;
    out_data_next  = {N_SLOTS * LANE_W{1'b0}};
    out_valid_next = {N_SLOTS * N_LINKS{1'b0}};
    out_last_next  = {N_SLOTS * N_LINKS{1'b0}};
    for (slot = 0; slot < N_SLOTS; slot = slot + 1) begin
      for (lane = 0; lane < N_LANES; lane = lane + 1) begin
        steer = owner[slot*N_LANES+lane] | grant[slot*N_LANES+lane];
        out_data_next[slot*LANE_W+:LANE_W] = out_data_next[slot*LANE_W+:LANE_W] |
            (lane_data[lane*LANE_W+:LANE_W] & {LANE_W{steer}});
        out_valid_next[slot*N_LINKS+:N_LINKS] = out_valid_next[slot*N_LINKS+:N_LINKS] |
            (lane_valid[lane*N_LINKS+:N_LINKS] & {N_LINKS{steer}});
        out_last_next[slot*N_LINKS+:N_LINKS] = out_last_next[slot*N_LINKS+:N_LINKS] |
            (lane_last[lane*N_LINKS+:N_LINKS] & {N_LINKS{steer}});
      end
    end
  end

  reg [ N_SLOTS*LANE_W-1:0] out_data_reg;
  reg [N_SLOTS*N_LINKS-1:0] out_valid_reg;
  reg [N_SLOTS*N_LINKS-1:0] out_last_reg;

  always @(posedge clk) begin
    out_data_reg <= out_data_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= {N_SLOTS * N_LINKS{1'b0}};
      out_last_reg  <= {N_SLOTS * N_LINKS{1'b0}};
    end else begin
      out_valid_reg <= out_valid_next;
      out_last_reg  <= out_last_next;
    end
  end

  assign m_link_tdata  = out_data_reg;
  assign m_link_tvalid = out_valid_reg;
  assign m_link_tlast  = out_last_reg;

  // Time-multiplex errors. After an error the lane stays silent for the rest
  // of a header window, so the other headers of the same bad event are not
  // counted again.
  reg [N_LANES*HOLD_W-1:0] hold_reg;
  reg [N_LANES-1:0] tm_error_lane;

  always @(*) begin : p_tm_error
    integer lane;
    for (lane = 0; lane < N_LANES; lane = lane + 1) begin
      tm_error_lane[lane] = lane_any_header[lane] & ~busy[lane] & ~granted[lane] &
          (hold_reg[lane*HOLD_W+:HOLD_W] == {HOLD_W{1'b0}});
    end
  end

  always @(posedge clk) begin : p_hold
    integer lane;
    if (!rst_n) begin
      hold_reg <= {N_LANES * HOLD_W{1'b0}};
    end else begin
      for (lane = 0; lane < N_LANES; lane = lane + 1) begin
        if (tm_error_lane[lane]) begin
          hold_reg[lane*HOLD_W+:HOLD_W] <= HOLD_CYCLES;
        end else if (hold_reg[lane*HOLD_W+:HOLD_W] != {HOLD_W{1'b0}}) begin
          hold_reg[lane*HOLD_W+:HOLD_W] <= hold_reg[lane*HOLD_W+:HOLD_W] - 1'b1;
        end
      end
    end
  end

  brm_tm_pulses #(
      .N(N_LANES)
  ) u_tm_error_pulses (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(tm_error_lane),
      .m_pulse (ev_tm_error)
  );

  // Discarded words, counted over two more register stages
  reg [N_LANES*N_LINKS-1:0] discard_reg;
  reg [N_LANES*LANE_CNT_W-1:0] lane_count_reg;
  reg [DISCARD_W-1:0] discard_cnt_reg;
  reg [N_LANES*LANE_CNT_W-1:0] lane_count_next;
  reg [DISCARD_W-1:0] discard_cnt_next;

  always @(*) begin : p_discard
    integer lane;
    integer link;
    discard_cnt_next = {DISCARD_W{1'b0}};
    for (lane = 0; lane < N_LANES; lane = lane + 1) begin
      lane_count_next[lane*LANE_CNT_W+:LANE_CNT_W] = {LANE_CNT_W{1'b0}};
      for (link = 0; link < N_LINKS; link = link + 1) begin
        lane_count_next[lane*LANE_CNT_W+:LANE_CNT_W] =
            lane_count_next[lane*LANE_CNT_W+:LANE_CNT_W] +
            {{(LANE_CNT_W - 1) {1'b0}}, discard_reg[lane*N_LINKS+link]};
      end
      discard_cnt_next = discard_cnt_next +
          {{(DISCARD_W - LANE_CNT_W) {1'b0}}, lane_count_reg[lane*LANE_CNT_W+:LANE_CNT_W]};
    end
  end

  always @(posedge clk) begin : p_discard_reg
    integer lane;
    if (!rst_n) begin
      discard_reg     <= {N_LANES * N_LINKS{1'b0}};
      lane_count_reg  <= {N_LANES * LANE_CNT_W{1'b0}};
      discard_cnt_reg <= {DISCARD_W{1'b0}};
    end else begin
      for (lane = 0; lane < N_LANES; lane = lane + 1) begin
        discard_reg[lane*N_LINKS+:N_LINKS] <= lane_valid[lane*N_LINKS+:N_LINKS] &
            ~{N_LINKS{busy[lane] | granted[lane]}};
      end
      lane_count_reg  <= lane_count_next;
      discard_cnt_reg <= discard_cnt_next;
    end
  end

  assign ev_discard_cnt = discard_cnt_reg;

endmodule
