`include "brm_defs.vh"

// One time-multiplex slot of the distributor. It locks to a header naming it
// after a quiet time and runs a 60-cycle grid, on which the lowest lane with a
// header in the window claims the slot and stays steered to its instance for
// the event window. We record the links that sent the slot a header since the
// last lock and the count of each, so a header of the next id up to 7 cycles
// before the window locks early only from a link the record lacks, and a late
// claim locks again only after a lone lock or a header that contradicts the
// record, which is how a grid taken from a stray header returns.
module brm_tm_slot (
    input  wire                                     clk,
    input  wire                                     rst_n,
    output wire [                 `BRM_N_LANES-1:0] m_eligible,
    input  wire [                 `BRM_N_LANES-1:0] s_request,
    input  wire [       `BRM_N_LANES*`BRM_ID_W-1:0] s_lane_id,
    input  wire [`BRM_N_LANES*`BRM_N_OBJ_LINKS-1:0] s_lane_hits,
    input  wire                                     s_primed,
    input  wire                                     s_named,
    input  wire                                     s_offgrid,
    output wire [                 `BRM_N_LANES-1:0] m_grant,
    output wire [                 `BRM_N_LANES-1:0] m_owner,
    output wire                                     m_evt_valid,
    output wire [                    `BRM_ID_W-1:0] m_evt_id,
    output wire [                `BRM_OFFSET_W-1:0] m_evt_offset,
    output wire [                `BRM_OFFSET_W-1:0] m_evt_advance
);

  localparam N_LANES = `BRM_N_LANES;
  localparam N_OBJ = `BRM_N_OBJ_LINKS;
  localparam ID_W = `BRM_ID_W;
  localparam OFFSET_W = `BRM_OFFSET_W;
  localparam COUNT_W = 6;
  localparam QUIET_W = 4;
  localparam PERIODS_W = 2;
  localparam HDR_COUNT_W = 3;
  localparam [COUNT_W-1:0] PERIOD = `BRM_EVENT_PERIOD;
  localparam [COUNT_W-1:0] LAST_COUNT = `BRM_EVENT_PERIOD - 1;
  localparam [COUNT_W-1:0] HDR_WINDOW = `BRM_HDR_WINDOW;
  localparam [COUNT_W-1:0] EARLY_FIRST = `BRM_EVENT_PERIOD - `BRM_HDR_WINDOW + 1;
  localparam [COUNT_W-1:0] EARLY_ID_LOAD = `BRM_EVENT_PERIOD - `BRM_HDR_WINDOW;
  localparam [COUNT_W-1:0] EVT_LAST = `BRM_EVT_WINDOW - 1;
  localparam [QUIET_W-1:0] QUIET_MIN = `BRM_HDR_WINDOW;
  localparam [PERIODS_W-1:0] UNLOCK_PERIODS = 2'd3;
  localparam [ID_W-1:0] ID_STEP = `BRM_N_SLOTS;

  reg locked_reg;
  reg fresh_reg;
  reg [N_OBJ-1:0] seen_reg;
  reg [N_OBJ-1:0] timed_reg;
  reg [N_OBJ*HDR_COUNT_W-1:0] offset_reg;
  reg suspect_reg;
  reg [ID_W-1:0] early_id_reg;
  reg [COUNT_W-1:0] count_reg;
  reg claimed_reg;
  reg [N_LANES-1:0] owner_reg;
  reg [ID_W-1:0] expect_reg;
  reg [ID_W-1:0] resync_id_reg;
  reg resync_valid_reg;
  reg [QUIET_W-1:0] quiet_reg;
  reg [COUNT_W-1:0] since_reg;
  reg [PERIODS_W-1:0] empty_periods_reg;
  reg offgrid_reg;
  reg check_reg;
  reg [ID_W-1:0] check_id_reg;
  reg evt_valid_reg;
  reg [ID_W-1:0] evt_id_reg;
  reg [OFFSET_W-1:0] evt_offset_reg;
  reg [OFFSET_W-1:0] evt_advance_reg;

  // Windows
  wire in_window = locked_reg & (count_reg < HDR_WINDOW) & ~claimed_reg;
  wire can_lock = ~locked_reg & (quiet_reg >= QUIET_MIN) & (since_reg >= PERIOD);
  wire early = locked_reg & (count_reg >= EARLY_FIRST);
  wire grid_end = locked_reg & (count_reg == LAST_COUNT);
  wire off_window = locked_reg & (count_reg >= HDR_WINDOW);
  wire in_header_counts = locked_reg & (count_reg < HDR_WINDOW);
  wire in_event_counts = locked_reg & (count_reg <= EVT_LAST);

  // An early header must carry the id of the next grid point and come from a
  // link that has sent the slot no header since the last lock. Every event
  // since then lacked that link, so a copy of a header that came on time is
  // no early lock.
  reg [N_LANES-1:0] eligible;

  always @(*) begin : p_eligible
    integer lane;
    for (lane = 0; lane < N_LANES; lane = lane + 1) begin
      eligible[lane] = in_window | can_lock |
          (early & (|(s_lane_hits[lane*N_OBJ+:N_OBJ] & ~seen_reg)) &
           (s_lane_id[lane*ID_W+:ID_W] == early_id_reg));
    end
  end

  assign m_eligible = eligible;

  // Lowest requesting lane wins
  reg [N_LANES-1:0] grant;
  reg [   ID_W-1:0] grant_id;

  always @(*) begin : p_grant
    integer lane;
    reg lower;
    grant    = {N_LANES{1'b0}};
    grant_id = {ID_W{1'b0}};
    lower    = 1'b0;
    for (lane = 0; lane < N_LANES; lane = lane + 1) begin
      grant[lane] = s_request[lane] & eligible[lane] & ~lower;
      lower = lower | s_request[lane];
      if (grant[lane]) begin
        grant_id = grant_id | s_lane_id[lane*ID_W+:ID_W];
      end
    end
  end

  // Link record. A header in the event window from a link that came at
  // another count since the last lock means the grid is not the one of the
  // events' links, so the next late claim locks again.
  reg [  N_OBJ-1:0] off_count;
  reg [N_LANES-1:0] lane_mismatch;

  always @(*) begin : p_mismatch
    integer link;
    integer lane;
    for (link = 0; link < N_OBJ; link = link + 1) begin
      off_count[link] = timed_reg[link] &
          ((offset_reg[link*HDR_COUNT_W+:HDR_COUNT_W] != count_reg[HDR_COUNT_W-1:0]) |
           (count_reg >= HDR_WINDOW));
    end
    for (lane = 0; lane < N_LANES; lane = lane + 1) begin
      lane_mismatch[lane] = in_event_counts & (|(s_lane_hits[lane*N_OBJ+:N_OBJ] & off_count));
    end
  end

  wire claim = |grant;
  wire late_claim = claim & in_window & (count_reg != {COUNT_W{1'b0}});
  wire claim_mismatch = |(grant & lane_mismatch);
  wire relock = late_claim & (fresh_reg | suspect_reg | claim_mismatch);
  wire lock = claim & (~locked_reg | early | relock);
  wire empty_period = ~claimed_reg & (offgrid_reg | (s_offgrid & off_window));
  wire unlock = grid_end & empty_period & (empty_periods_reg == UNLOCK_PERIODS - 2'd1);

  // Links that sent the slot a header with its events since the last lock,
  // and the count of the first header of each in the header window. A second
  // link ends the freshness of a lock.
  reg [N_LANES-1:0] steered;
  reg [N_OBJ-1:0] steered_hits;

  always @(*) begin : p_steered_hits
    integer lane;
    steered_hits = {N_OBJ{1'b0}};
    for (lane = 0; lane < N_LANES; lane = lane + 1) begin
      steered[lane] = grant[lane] | owner_reg[lane];
      if (steered[lane]) begin
        steered_hits = steered_hits | s_lane_hits[lane*N_OBJ+:N_OBJ];
      end
    end
  end

  wire [N_OBJ-1:0] first_hits = steered_hits & ~seen_reg;
  wire [N_OBJ-1:0] seen_next = (lock ? {N_OBJ{1'b0}} : seen_reg) | steered_hits;
  wire seen_links_two = |(seen_reg & (seen_reg - 1'b1));
  wire steered_mismatch = |(steered & lane_mismatch);
  wire on_time_claim = claim & in_window & (count_reg == {COUNT_W{1'b0}});

  always @(posedge clk) begin : p_record
    integer link;
    if (!rst_n) begin
      timed_reg   <= {N_OBJ{1'b0}};
      suspect_reg <= 1'b0;
    end else begin
      for (link = 0; link < N_OBJ; link = link + 1) begin
        if (lock) begin
          timed_reg[link] <= steered_hits[link];
        end else if (first_hits[link]) begin
          timed_reg[link] <= in_header_counts;
        end
      end

      if (lock || on_time_claim) begin
        suspect_reg <= 1'b0;
      end else if (steered_mismatch) begin
        suspect_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : p_offsets
    integer link;
    for (link = 0; link < N_OBJ; link = link + 1) begin
      if (lock) begin
        offset_reg[link*HDR_COUNT_W+:HDR_COUNT_W] <= {HDR_COUNT_W{1'b0}};
      end else if (first_hits[link]) begin
        offset_reg[link*HDR_COUNT_W+:HDR_COUNT_W] <= count_reg[HDR_COUNT_W-1:0];
      end
    end
  end

  // An early lock gains 1 to 7 cycles, so three bits of the difference do
  wire [OFFSET_W-1:0] early_move = PERIOD[OFFSET_W-1:0] - count_reg[OFFSET_W-1:0];

  // Grid and lock state
  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg        <= 1'b0;
      fresh_reg         <= 1'b0;
      seen_reg          <= {N_OBJ{1'b0}};
      count_reg         <= {COUNT_W{1'b0}};
      claimed_reg       <= 1'b0;
      empty_periods_reg <= {PERIODS_W{1'b0}};
      offgrid_reg       <= 1'b0;
    end else begin
      if (lock) begin
        locked_reg <= 1'b1;
        count_reg  <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (unlock) begin
        locked_reg <= 1'b0;
        count_reg  <= {COUNT_W{1'b0}};
      end else if (grid_end) begin
        count_reg <= {COUNT_W{1'b0}};
      end else if (locked_reg) begin
        count_reg <= count_reg + 1'b1;
      end

      if (claim) begin
        claimed_reg <= 1'b1;
      end else if (grid_end) begin
        claimed_reg <= 1'b0;
      end

      if (lock) begin
        fresh_reg <= 1'b1;
      end else if (claim || seen_links_two) begin
        fresh_reg <= 1'b0;
      end

      seen_reg <= seen_next;

      if (lock || (grid_end && !empty_period)) begin
        empty_periods_reg <= {PERIODS_W{1'b0}};
      end else if (grid_end) begin
        empty_periods_reg <= unlock ? {PERIODS_W{1'b0}} : empty_periods_reg + 1'b1;
      end

      if (lock || grid_end) begin
        offgrid_reg <= 1'b0;
      end else if (s_offgrid && off_window) begin
        offgrid_reg <= 1'b1;
      end
    end
  end

  // Quiet time and time since the last start
  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_reg <= {QUIET_W{1'b0}};
      since_reg <= PERIOD;
    end else begin
      if (locked_reg || s_named || !s_primed) begin
        quiet_reg <= {QUIET_W{1'b0}};
      end else if (quiet_reg != QUIET_MIN) begin
        quiet_reg <= quiet_reg + 1'b1;
      end

      if (claim) begin
        since_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (since_reg != PERIOD) begin
        since_reg <= since_reg + 1'b1;
      end
    end
  end

  // Lane steering
  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg <= {N_LANES{1'b0}};
    end else if (claim) begin
      owner_reg <= grant;
    end else if (locked_reg && count_reg == EVT_LAST) begin
      owner_reg <= {N_LANES{1'b0}};
    end
  end

  // Expected id. The header id of a claim on the grid is checked one cycle
  // later to keep the compare and add off the claim path.
  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg        <= 1'b0;
      resync_valid_reg <= 1'b0;
    end else begin
      check_reg <= claim & ~lock;

      if (lock || unlock || (grid_end && !claimed_reg)) begin
        resync_valid_reg <= 1'b0;
      end else if (check_reg) begin
        resync_valid_reg <= (check_id_reg != expect_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (claim) begin
      check_id_reg <= grant_id;
    end

    if (lock) begin
      expect_reg <= grant_id;
    end else if (grid_end) begin
      expect_reg <= expect_reg + ID_STEP;
    end else if (check_reg && check_id_reg != expect_reg && resync_valid_reg && check_id_reg == resync_id_reg) begin
      expect_reg <= check_id_reg;
    end

    if (check_reg) begin
      resync_id_reg <= check_id_reg + ID_STEP;
    end

    if (count_reg == EARLY_ID_LOAD) begin
      early_id_reg <= expect_reg + ID_STEP;
    end
  end

  // Event start, registered with the steered beat
  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
    end else begin
      evt_valid_reg <= claim;
    end
  end

  always @(posedge clk) begin
    if (claim) begin
      evt_id_reg      <= lock ? grant_id : expect_reg;
      evt_offset_reg  <= lock ? {OFFSET_W{1'b0}} : count_reg[OFFSET_W-1:0];
      evt_advance_reg <= early ? early_move : {OFFSET_W{1'b0}};
    end
  end

  assign m_grant       = grant;
  assign m_owner       = owner_reg;
  assign m_evt_valid   = evt_valid_reg;
  assign m_evt_id      = evt_id_reg;
  assign m_evt_offset  = evt_offset_reg;
  assign m_evt_advance = evt_advance_reg;

endmodule
