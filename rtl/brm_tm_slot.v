`include "brm_defs.vh"

// One time-multiplex slot of the distributor. An unlocked slot locks to a
// header naming it once it has been quiet for a while and then runs a 60-cycle
// grid, on which the lowest requesting lane in the header window claims the
// slot and stays steered to the instance until the end of the event window.
// A header up to 7 cycles before the window that carries the next expected id
// locks the slot again there, and its start carries the cycles gained, so
// the instance and the collector can move the events before it back to keep
// 60 cycles between events. The first claim after a lock that comes after the
// grid point locks the slot again too, so a grid taken from a stray or early
// header returns to the events' earliest link. The expected id advances by 6
// at every grid point and is reloaded from a mismatching header only when the
// next event continues from it.
module brm_tm_slot (
    input  wire                              clk,
    input  wire                              rst_n,
    output wire [          `BRM_N_LANES-1:0] m_eligible,
    input  wire [          `BRM_N_LANES-1:0] s_request,
    input  wire [`BRM_N_LANES*`BRM_ID_W-1:0] s_lane_id,
    input  wire [          `BRM_N_LANES-1:0] s_lane_new,
    input  wire                              s_primed,
    input  wire                              s_named,
    input  wire                              s_offgrid,
    output wire [          `BRM_N_LANES-1:0] m_grant,
    output wire [          `BRM_N_LANES-1:0] m_owner,
    output wire                              m_evt_valid,
    output wire [             `BRM_ID_W-1:0] m_evt_id,
    output wire [         `BRM_OFFSET_W-1:0] m_evt_offset,
    output wire [         `BRM_OFFSET_W-1:0] m_evt_advance
);

  localparam N_LANES = `BRM_N_LANES;
  localparam ID_W = `BRM_ID_W;
  localparam OFFSET_W = `BRM_OFFSET_W;
  localparam COUNT_W = 6;
  localparam QUIET_W = 4;
  localparam PERIODS_W = 2;
  localparam [COUNT_W-1:0] PERIOD = `BRM_EVENT_PERIOD;
  localparam [COUNT_W-1:0] LAST_COUNT = `BRM_EVENT_PERIOD - 1;
  localparam [COUNT_W-1:0] HDR_WINDOW = `BRM_HDR_WINDOW;
  localparam [COUNT_W-1:0] EARLY_FIRST = `BRM_EVENT_PERIOD - `BRM_HDR_WINDOW + 1;
  localparam [COUNT_W-1:0] EARLY_ID_LOAD = `BRM_EVENT_PERIOD - `BRM_HDR_WINDOW;
  localparam [COUNT_W-1:0] EVT_LAST = `BRM_EVT_WINDOW - 1;
  localparam [QUIET_W-1:0] QUIET_MIN = `BRM_HDR_WINDOW;
  localparam [PERIODS_W-1:0] UNLOCK_PERIODS = 2'd3;
  localparam [ID_W-1:0] ID_STEP = `BRM_N_SLOTS;

  reg                  locked_reg;
  reg                  fresh_reg;
  reg  [     ID_W-1:0] early_id_reg;
  reg  [  COUNT_W-1:0] count_reg;
  reg                  claimed_reg;
  reg  [  N_LANES-1:0] owner_reg;
  reg  [     ID_W-1:0] expect_reg;
  reg  [     ID_W-1:0] resync_id_reg;
  reg                  resync_valid_reg;
  reg  [  QUIET_W-1:0] quiet_reg;
  reg  [  COUNT_W-1:0] since_reg;
  reg  [PERIODS_W-1:0] empty_periods_reg;
  reg                  offgrid_reg;
  reg                  check_reg;
  reg  [     ID_W-1:0] check_id_reg;
  reg                  evt_valid_reg;
  reg  [     ID_W-1:0] evt_id_reg;
  reg  [ OFFSET_W-1:0] evt_offset_reg;
  reg  [ OFFSET_W-1:0] evt_advance_reg;

  // Windows
  wire                 in_window = locked_reg & (count_reg < HDR_WINDOW) & ~claimed_reg;
  wire                 can_lock = ~locked_reg & (quiet_reg >= QUIET_MIN) & (since_reg >= PERIOD);
  wire                 early = locked_reg & (count_reg >= EARLY_FIRST);
  wire                 grid_end = locked_reg & (count_reg == LAST_COUNT);
  wire                 off_window = locked_reg & (count_reg >= HDR_WINDOW);

  // An early header must carry the id of the next grid point and come from a
  // link that sent the slot no header in its lane's last frame, so a copy of
  // a header that came on time is no early lock.
  reg  [  N_LANES-1:0] eligible;

  always @(*) begin : p_eligible
    integer lane;
    for (lane = 0; lane < N_LANES; lane = lane + 1) begin
      eligible[lane] = in_window | can_lock |
          (early & s_lane_new[lane] &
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

  wire claim = |grant;
  wire late_claim = claim & in_window & (count_reg != {COUNT_W{1'b0}});
  wire lock = claim & (~locked_reg | early | (late_claim & fresh_reg));
  wire empty_period = ~claimed_reg & (offgrid_reg | (s_offgrid & off_window));
  wire unlock = grid_end & empty_period & (empty_periods_reg == UNLOCK_PERIODS - 2'd1);
  // An early lock gains 1 to 7 cycles, so three bits of the difference do
  wire [OFFSET_W-1:0] early_move = PERIOD[OFFSET_W-1:0] - count_reg[OFFSET_W-1:0];

  // Grid and lock state
  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg        <= 1'b0;
      fresh_reg         <= 1'b0;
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
      end else if (claim) begin
        fresh_reg <= 1'b0;
      end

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
