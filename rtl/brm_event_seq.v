`include "brm_defs.vh"

// Event sequencer. It accepts event starts, keeps the receiver windows of the
// newest event and holds up to eight event contexts, each with its own timer
// counting instance cycles from the event's T0. Every strobe leaves one cycle
// ahead of its schedule cycle, because each unit that takes it registers a copy
// of its own. Timer strobes are registered compares with their context fields,
// and the strobes that follow the event start or the receiver flags are sent as
// the next-state values of those inputs.
module brm_event_seq (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_evt_valid,
    input  wire [31:0] s_evt_id,
    input  wire [ 2:0] s_evt_slot,
    input  wire [ 2:0] s_evt_offset,
    input  wire [ 2:0] s_evt_advance,
    input  wire        cfg_epoch,
    output wire        rx_start,
    output wire [31:0] rx_id,
    output wire [ 2:0] rx_slot,
    output wire        rx_win_hdr,
    output wire        rx_win_evt,
    output wire        rx_deadline,
    input  wire [19:0] rx_err_crc,
    input  wire [19:0] rx_err_framing,
    input  wire [19:0] rx_err_id,
    input  wire        vtx_err_crc,
    input  wire        vtx_err_framing,
    input  wire        vtx_err_id,
    input  wire [ 9:0] vtx_zpv,
    input  wire        vtx_zpv_valid,
    output wire        ev_event,
    output wire        ev_link_valid,
    output wire [20:0] ev_link_crc,
    output wire [20:0] ev_link_framing,
    output wire [20:0] ev_link_id,
    output wire        rgn_close,
    input  wire        rpt_valid,
    input  wire [17:0] rpt_overrun,
    input  wire        rpt_truncated,
    output wire        ev_overrun,
    output wire        load_start,
    output wire [ 1:0] load_slot,
    output wire [ 2:0] load_pop,
    output wire [ 2:0] load_ctx,
    output wire        load_epoch,
    output wire [ 9:0] load_zpv,
    output wire        load_zpv_valid,
    output wire        out_start,
    output wire        out_retire,
    output wire [ 2:0] out_ctx,
    output wire [31:0] out_id,
    output wire [15:0] out_flags,
    output wire        ev_flagged
);

  localparam ID_W = `BRM_ID_W;
  localparam SLOT_W = `BRM_SLOT_W;
  localparam OFFSET_W = `BRM_OFFSET_W;
  localparam N_CTX = `BRM_N_CTX;
  localparam CTX_W = `BRM_CTX_W;
  localparam Z0_W = `BRM_Z0_W;
  localparam FLAGS_W = `BRM_FLAGS_W;

  // Newest-event time saturates past the start spacing check
  localparam AGE_W = 7;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_PERIOD = `BRM_EVENT_PERIOD;

  // Spacing thresholds, one per value of offset minus advance
  localparam [AGE_W-1:0] MAX_SHIFT = (1 << OFFSET_W) - 1;
  localparam N_REACHED = (2 << OFFSET_W) - 1;
  localparam [AGE_W-1:0] AGE_REACHED_LOW = AGE_PERIOD - MAX_SHIFT;

  // Receiver windows, in the time of the cycle that holds the registered beat
  localparam [AGE_W-1:0] AGE_HDR_LAST = `BRM_HDR_WINDOW;
  localparam [AGE_W-1:0] AGE_EVT_LAST = `BRM_EVT_WINDOW;
  localparam [AGE_W-1:0] AGE_DEADLINE = `BRM_T_DEADLINE + 1;

  // Context timer compares, one cycle ahead of each registered strobe and
  // one more for the copy at the unit
  localparam TIMER_W = 8;
  localparam LEAD = 2;
  localparam [TIMER_W-1:0] TIME_FLAGS = `BRM_T_FLAGS;
  localparam [TIMER_W-1:0] TIME_CLOSE = `BRM_T_CLOSE - LEAD;
  localparam [TIMER_W-1:0] TIME_REPORT = `BRM_T_REPORT;
  localparam [TIMER_W-1:0] TIME_LOAD0 = `BRM_T_LOAD - LEAD;
  localparam [TIMER_W-1:0] TIME_LOAD1 = `BRM_T_LOAD + `BRM_SLOT_PERIOD - LEAD;
  localparam [TIMER_W-1:0] TIME_LOAD2 = `BRM_T_LOAD + 2 * `BRM_SLOT_PERIOD - LEAD;
  localparam [TIMER_W-1:0] TIME_OUT = `BRM_T_OUT_FIRST - 1 - LEAD;

  localparam [1:0] LOAD_SLOT0 = 2'd0;
  localparam [1:0] LOAD_SLOT1 = 2'd1;
  localparam [1:0] LOAD_SLOT2 = 2'd2;

  // Newest event
  reg  [        AGE_W-1:0] age_reg;
  reg  [        AGE_W-1:0] age_next;
  reg  [    N_REACHED-1:0] age_reached_reg;
  reg  [    N_REACHED-1:0] age_reached_next;
  reg  [        CTX_W-1:0] alloc_reg;
  reg  [         ID_W-1:0] rx_id_reg;
  reg  [       SLOT_W-1:0] rx_slot_reg;

  // Contexts
  reg  [        N_CTX-1:0] active_reg;
  reg  [        N_CTX-1:0] active_next;
  reg  [N_CTX*TIMER_W-1:0] timer_reg;
  reg  [N_CTX*TIMER_W-1:0] timer_next;
  reg  [   N_CTX*ID_W-1:0] ctx_id_reg;
  reg  [   N_CTX*ID_W-1:0] ctx_id_next;
  reg  [        N_CTX-1:0] ctx_epoch_reg;
  reg  [        N_CTX-1:0] ctx_epoch_next;
  reg  [   N_CTX*Z0_W-1:0] ctx_zpv_reg;
  reg  [   N_CTX*Z0_W-1:0] ctx_zpv_next;
  reg  [        N_CTX-1:0] ctx_zpv_valid_reg;
  reg  [        N_CTX-1:0] ctx_zpv_valid_next;
  reg  [        N_CTX-1:0] ctx_crc_reg;
  reg  [        N_CTX-1:0] ctx_crc_next;
  reg  [        N_CTX-1:0] ctx_framing_reg;
  reg  [        N_CTX-1:0] ctx_framing_next;
  reg  [        N_CTX-1:0] ctx_id_err_reg;
  reg  [        N_CTX-1:0] ctx_id_err_next;
  reg  [        N_CTX-1:0] ctx_vertex_reg;
  reg  [        N_CTX-1:0] ctx_vertex_next;
  reg  [        N_CTX-1:0] ctx_overrun_reg;
  reg  [        N_CTX-1:0] ctx_overrun_next;
  reg  [        N_CTX-1:0] ctx_trunc_reg;
  reg  [        N_CTX-1:0] ctx_trunc_next;

  // Strobes and their fields. report_reg is our own copy of the regionizer's
  // report strobe, which comes a cycle ahead of the report.
  reg                      report_reg;
  reg                      close_reg;
  reg                      load_reg;
  reg  [              1:0] load_slot_reg;
  reg  [              1:0] load_slot_next;
  reg  [              2:0] load_pop_reg;
  reg  [              2:0] load_pop_next;
  reg  [        CTX_W-1:0] load_ctx_reg;
  reg  [        CTX_W-1:0] load_ctx_next;
  reg                      load_epoch_reg;
  reg                      load_epoch_next;
  reg  [         Z0_W-1:0] load_zpv_reg;
  reg  [         Z0_W-1:0] load_zpv_next;
  reg                      load_zpv_valid_reg;
  reg                      load_zpv_valid_next;
  reg                      out_reg;
  reg                      retire_reg;
  reg  [        CTX_W-1:0] out_ctx_reg;
  reg  [        CTX_W-1:0] out_ctx_next;
  reg  [         ID_W-1:0] out_id_reg;
  reg  [         ID_W-1:0] out_id_next;
  reg  [      FLAGS_W-1:0] out_flags_reg;
  reg  [      FLAGS_W-1:0] out_flags_next;
  reg                      flagged_reg;

  // Timer hits per context
  reg  [        N_CTX-1:0] hit_flags;
  reg  [        N_CTX-1:0] hit_close;
  reg  [        N_CTX-1:0] hit_report;
  reg  [        N_CTX-1:0] hit_load0;
  reg  [        N_CTX-1:0] hit_load1;
  reg  [        N_CTX-1:0] hit_load2;
  reg  [        N_CTX-1:0] hit_out;
  wire [        N_CTX-1:0] hit_load = hit_load0 | hit_load1 | hit_load2;

  // Start acceptance, by T0 spacing. Bit j of age_reached_reg is set once the
  // newest event's age has reached 53 + j, which turns the test of age plus
  // advance against 60 plus offset into a select by the start's own fields.
  wire [       OFFSET_W:0] reached_index = {1'b0, s_evt_offset} + {1'b0, ~s_evt_advance};
  wire [      N_REACHED:0] reached_table = {1'b0, age_reached_reg};
  wire                     accept = s_evt_valid & reached_table[reached_index];
  wire [      TIMER_W-1:0] start_time = {{(TIMER_W - OFFSET_W) {1'b0}}, s_evt_offset} + 1'b1;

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

  // Giving way. A start that only the advance of an early lock lets in comes
  // under a period after the newest event, whose grid point was late. That
  // event then loads no region and sends nothing, so the pipelines keep
  // their 20-cycle slots, and the collector sends a flagged null event in its
  // place. Its close, report and bank pops still run, so the stores rotate,
  // and its retire strobe still pops the spy's playback flag.
  wire [OFFSET_W:0] spaced_index = {1'b0, s_evt_offset} + MAX_SHIFT[OFFSET_W:0];
  wire give_way = accept & ~age_reached_reg[spaced_index];
  wire [CTX_W-1:0] newest = alloc_reg - 1'b1;
  reg [N_CTX-1:0] void_reg;
  reg [N_CTX-1:0] void_next;

  always @* begin : give_way_mark
    integer ctx;

    void_next = void_reg;
    for (ctx = 0; ctx < N_CTX; ctx = ctx + 1) begin
      if (give_way && newest == ctx[CTX_W-1:0]) begin
        void_next[ctx] = 1'b1;
      end
      if (accept && alloc_reg == ctx[CTX_W-1:0]) begin
        void_next[ctx] = 1'b0;
      end
    end
  end

  // Timer compares
  always @* begin : timer_compare
    integer ctx;

    for (ctx = 0; ctx < N_CTX; ctx = ctx + 1) begin
      hit_flags[ctx]  = active_reg[ctx] & (timer_reg[ctx*TIMER_W+:TIMER_W] == TIME_FLAGS);
      hit_close[ctx]  = active_reg[ctx] & (timer_reg[ctx*TIMER_W+:TIMER_W] == TIME_CLOSE);
      hit_report[ctx] = active_reg[ctx] & (timer_reg[ctx*TIMER_W+:TIMER_W] == TIME_REPORT);
      hit_load0[ctx]  = active_reg[ctx] & (timer_reg[ctx*TIMER_W+:TIMER_W] == TIME_LOAD0);
      hit_load1[ctx]  = active_reg[ctx] & (timer_reg[ctx*TIMER_W+:TIMER_W] == TIME_LOAD1);
      hit_load2[ctx]  = active_reg[ctx] & (timer_reg[ctx*TIMER_W+:TIMER_W] == TIME_LOAD2);
      hit_out[ctx]    = active_reg[ctx] & (timer_reg[ctx*TIMER_W+:TIMER_W] == TIME_OUT);
    end
  end

  // Context updates
  always @* begin : context_update
    integer ctx;

    active_next        = active_reg;
    timer_next         = timer_reg;
    ctx_id_next        = ctx_id_reg;
    ctx_epoch_next     = ctx_epoch_reg;
    ctx_zpv_next       = ctx_zpv_reg;
    ctx_zpv_valid_next = ctx_zpv_valid_reg;
    ctx_crc_next       = ctx_crc_reg;
    ctx_framing_next   = ctx_framing_reg;
    ctx_id_err_next    = ctx_id_err_reg;
    ctx_vertex_next    = ctx_vertex_reg;
    ctx_overrun_next   = ctx_overrun_reg;
    ctx_trunc_next     = ctx_trunc_reg;

    for (ctx = 0; ctx < N_CTX; ctx = ctx + 1) begin
      if (active_reg[ctx]) begin
        timer_next[ctx*TIMER_W+:TIMER_W] = timer_reg[ctx*TIMER_W+:TIMER_W] + 1'b1;
      end

      if (hit_flags[ctx]) begin
        ctx_crc_next[ctx]            = |rx_err_crc;
        ctx_framing_next[ctx]        = |rx_err_framing;
        ctx_id_err_next[ctx]         = |rx_err_id;
        ctx_vertex_next[ctx]         = vtx_err_crc | vtx_err_framing | vtx_err_id;
        ctx_zpv_next[ctx*Z0_W+:Z0_W] = vtx_zpv;
        ctx_zpv_valid_next[ctx]      = vtx_zpv_valid;
      end

      if (hit_report[ctx] && report_reg) begin
        ctx_overrun_next[ctx] = |rpt_overrun;
        ctx_trunc_next[ctx]   = rpt_truncated;
      end

      // The context is free once the output registers have its fields
      if (hit_out[ctx]) begin
        active_next[ctx] = 1'b0;
      end

      if (accept && alloc_reg == ctx[CTX_W-1:0]) begin
        active_next[ctx]                 = 1'b1;
        timer_next[ctx*TIMER_W+:TIMER_W] = start_time;
        ctx_id_next[ctx*ID_W+:ID_W]      = s_evt_id;
        ctx_epoch_next[ctx]              = cfg_epoch;
        ctx_overrun_next[ctx]            = 1'b0;
        ctx_trunc_next[ctx]              = 1'b0;
      end
    end
  end

  // Load fields, from the context whose load is due
  always @* begin : load_select
    integer ctx;

    load_ctx_next       = {CTX_W{1'b0}};
    load_epoch_next     = 1'b0;
    load_zpv_next       = {Z0_W{1'b0}};
    load_zpv_valid_next = 1'b0;
    for (ctx = 0; ctx < N_CTX; ctx = ctx + 1) begin
      if (hit_load[ctx]) begin
        load_ctx_next       = load_ctx_next | ctx[CTX_W-1:0];
        load_epoch_next     = load_epoch_next | ctx_epoch_reg[ctx];
        load_zpv_next       = load_zpv_next | ctx_zpv_reg[ctx*Z0_W+:Z0_W];
        load_zpv_valid_next = load_zpv_valid_next | ctx_zpv_valid_reg[ctx];
      end
    end

    if (|hit_load1) begin
      load_slot_next = LOAD_SLOT1;
    end else if (|hit_load2) begin
      load_slot_next = LOAD_SLOT2;
    end else begin
      load_slot_next = LOAD_SLOT0;
    end

    // Bank pops, one per slot
    load_pop_next = {
      (|hit_load) && (load_slot_next == LOAD_SLOT2),
      (|hit_load) && (load_slot_next == LOAD_SLOT1),
      (|hit_load) && (load_slot_next == LOAD_SLOT0)
    };
  end

  // Output fields, from the context whose output is due
  always @* begin : out_select
    integer ctx;

    out_ctx_next   = {CTX_W{1'b0}};
    out_id_next    = {ID_W{1'b0}};
    out_flags_next = {FLAGS_W{1'b0}};
    for (ctx = 0; ctx < N_CTX; ctx = ctx + 1) begin
      if (hit_out[ctx]) begin
        out_ctx_next = out_ctx_next | ctx[CTX_W-1:0];
        out_id_next = out_id_next | ctx_id_reg[ctx*ID_W+:ID_W];
        out_flags_next[`BRM_FLAG_CRC] = out_flags_next[`BRM_FLAG_CRC] | ctx_crc_reg[ctx];
        out_flags_next[`BRM_FLAG_FRAMING] = out_flags_next[`BRM_FLAG_FRAMING] | ctx_framing_reg[ctx];
        out_flags_next[`BRM_FLAG_ID] = out_flags_next[`BRM_FLAG_ID] | ctx_id_err_reg[ctx];
        out_flags_next[`BRM_FLAG_VERTEX] = out_flags_next[`BRM_FLAG_VERTEX] | ctx_vertex_reg[ctx];
        out_flags_next[`BRM_FLAG_OVERRUN] = out_flags_next[`BRM_FLAG_OVERRUN] | ctx_overrun_reg[ctx];
        out_flags_next[`BRM_FLAG_TRUNC] = out_flags_next[`BRM_FLAG_TRUNC] | ctx_trunc_reg[ctx];
        out_flags_next[`BRM_FLAG_EPOCH] = out_flags_next[`BRM_FLAG_EPOCH] | ctx_epoch_reg[ctx];
      end
    end

    // Substitution is added by the collector, so it never appears here
    out_flags_next[`BRM_FLAG_ERROR] = out_flags_next[`BRM_FLAG_CRC] |
                                      out_flags_next[`BRM_FLAG_FRAMING] |
                                      out_flags_next[`BRM_FLAG_ID] |
                                      out_flags_next[`BRM_FLAG_VERTEX] |
                                      out_flags_next[`BRM_FLAG_OVERRUN] |
                                      out_flags_next[`BRM_FLAG_SUBST];
  end

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg           <= AGE_MAX;
      age_reached_reg   <= {N_REACHED{1'b1}};
      alloc_reg         <= {CTX_W{1'b0}};
      active_reg        <= {N_CTX{1'b0}};
      void_reg          <= {N_CTX{1'b0}};
      timer_reg         <= {N_CTX * TIMER_W{1'b0}};
      ctx_zpv_valid_reg <= {N_CTX{1'b0}};
      ctx_crc_reg       <= {N_CTX{1'b0}};
      ctx_framing_reg   <= {N_CTX{1'b0}};
      ctx_id_err_reg    <= {N_CTX{1'b0}};
      ctx_vertex_reg    <= {N_CTX{1'b0}};
      ctx_overrun_reg   <= {N_CTX{1'b0}};
      ctx_trunc_reg     <= {N_CTX{1'b0}};
      ctx_epoch_reg     <= {N_CTX{1'b0}};
      report_reg        <= 1'b0;
      close_reg         <= 1'b0;
      load_reg          <= 1'b0;
      load_pop_reg      <= 3'b000;
      out_reg           <= 1'b0;
      retire_reg        <= 1'b0;
      flagged_reg       <= 1'b0;
      out_ctx_reg       <= {CTX_W{1'b0}};
      out_id_reg        <= {ID_W{1'b0}};
      out_flags_reg     <= {FLAGS_W{1'b0}};
    end else begin
      age_reg           <= age_next;
      age_reached_reg   <= age_reached_next;
      alloc_reg         <= accept ? alloc_reg + 1'b1 : alloc_reg;
      active_reg        <= active_next;
      void_reg          <= void_next;
      timer_reg         <= timer_next;
      ctx_zpv_valid_reg <= ctx_zpv_valid_next;
      ctx_crc_reg       <= ctx_crc_next;
      ctx_framing_reg   <= ctx_framing_next;
      ctx_id_err_reg    <= ctx_id_err_next;
      ctx_vertex_reg    <= ctx_vertex_next;
      ctx_overrun_reg   <= ctx_overrun_next;
      ctx_trunc_reg     <= ctx_trunc_next;
      ctx_epoch_reg     <= ctx_epoch_next;
      report_reg        <= rpt_valid;
      close_reg         <= |hit_close;
      load_reg          <= |(hit_load & ~void_reg);
      load_pop_reg      <= load_pop_next;
      out_reg           <= |(hit_out & ~void_reg);
      retire_reg        <= |hit_out;
      flagged_reg       <= (|(hit_out & ~void_reg)) & out_flags_next[`BRM_FLAG_ERROR];
      if (|hit_out) begin
        out_ctx_reg   <= out_ctx_next;
        out_id_reg    <= out_id_next;
        out_flags_reg <= out_flags_next;
      end
    end
  end

  // Data registers
  always @(posedge clk) begin
    ctx_id_reg  <= ctx_id_next;
    ctx_zpv_reg <= ctx_zpv_next;
    if (accept) begin
      rx_id_reg   <= s_evt_id;
      rx_slot_reg <= s_evt_slot;
    end
    load_slot_reg      <= load_slot_next;
    load_ctx_reg       <= load_ctx_next;
    load_epoch_reg     <= load_epoch_next;
    load_zpv_reg       <= load_zpv_next;
    load_zpv_valid_reg <= load_zpv_valid_next;
  end

  // Next-state strobes, registered by the copies at the receivers and at the
  // counters. The event id and slot are held for the whole event and go out
  // as they are. The windows compare age_reg rather than age_next, since a
  // start always opens both, which keeps accept to one gate before the ports.
  assign rx_start        = accept;
  assign rx_id           = rx_id_reg;
  assign rx_slot         = rx_slot_reg;
  assign rx_win_hdr      = accept | (age_reg < AGE_HDR_LAST);
  assign rx_win_evt      = accept | (age_reg < AGE_EVT_LAST);
  assign rx_deadline     = !accept & (age_reg == AGE_DEADLINE - 1'b1);
  assign ev_event        = accept;
  assign ev_link_valid   = |hit_flags;
  assign ev_link_crc     = {vtx_err_crc, rx_err_crc};
  assign ev_link_framing = {vtx_err_framing, rx_err_framing};
  assign ev_link_id      = {vtx_err_id, rx_err_id};
  assign ev_overrun      = report_reg & (|hit_report) & (|rpt_overrun);
  assign rgn_close       = close_reg;
  assign load_start      = load_reg;
  assign load_slot       = load_slot_reg;
  assign load_pop        = load_pop_reg;
  assign load_ctx        = load_ctx_reg;
  assign load_epoch      = load_epoch_reg;
  assign load_zpv        = load_zpv_reg;
  assign load_zpv_valid  = load_zpv_valid_reg;
  assign out_start       = out_reg;
  assign out_retire      = retire_reg;
  assign out_ctx         = out_ctx_reg;
  assign out_id          = out_id_reg;
  assign out_flags       = out_flags_reg;
  assign ev_flagged      = flagged_reg;

endmodule
