`include "brm_defs.vh"

// One output lane of the time-multiplex collector. Every started event of the
// lane's slot is queued with the cycle its first beat is due. A new event
// moves the queued ones earlier where that keeps 60 cycles between events,
// which an early lock of the slot needs. At the due
// cycle we forward the instance's 48 beats if all six streams show the
// scheduled id and send flagged null beats otherwise, and a stream that later
// stops or changes its id sends null beats to the end of the event. An event
// due under 60 cycles after the last beat 0 sends no beat and counts as
// substituted.
module brm_tm_collect_lane #(
    parameter TIME_W = 9
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [                     TIME_W-1:0] s_now,
    input  wire                                   s_sched_valid,
    input  wire [                  `BRM_ID_W-1:0] s_sched_id,
    input  wire [              `BRM_OFFSET_W-1:0] s_sched_offset,
    input  wire [ `BRM_N_STREAMS*`BRM_DATA_W-1:0] s_cand_tdata,
    input  wire [             `BRM_N_STREAMS-1:0] s_cand_tvalid,
    input  wire [`BRM_N_STREAMS*`BRM_TUSER_W-1:0] s_cand_tuser,
    output wire [ `BRM_N_STREAMS*`BRM_DATA_W-1:0] m_cand_tdata,
    output wire [             `BRM_N_STREAMS-1:0] m_cand_tvalid,
    output wire [             `BRM_N_STREAMS-1:0] m_cand_tlast,
    output wire [`BRM_N_STREAMS*`BRM_TUSER_W-1:0] m_cand_tuser,
    output wire                                   m_subst,
    output wire                                   m_order_error
);

  localparam N_STREAMS = `BRM_N_STREAMS;
  localparam DATA_W = `BRM_DATA_W;
  localparam USER_W = `BRM_TUSER_W;
  localparam ID_W = `BRM_ID_W;
  localparam FLAGS_W = `BRM_FLAGS_W;
  localparam OFFSET_W = `BRM_OFFSET_W;
  localparam PTR_W = 3;
  localparam DEPTH = 8;
  localparam BEAT_W = 6;
  localparam [TIME_W-1:0] DUE_DELAY = `BRM_T_OUT_FIRST;
  localparam [BEAT_W-1:0] LAST_BEAT = `BRM_OUT_BEATS - 1;
  localparam [BEAT_W-1:0] SPACED = `BRM_EVENT_PERIOD - 1;
  localparam [TIME_W-1:0] PERIOD = `BRM_EVENT_PERIOD;
  localparam [FLAGS_W-1:0] SUBST_FLAGS = (1 << `BRM_FLAG_ERROR) | (1 << `BRM_FLAG_SUBST);

  // Schedule FIFO of (id, due cycle)
  reg [ID_W-1:0] fifo_id_reg[0:DEPTH-1];
  reg [TIME_W-1:0] fifo_due_reg[0:DEPTH-1];
  reg [DEPTH-1:0] fifo_moved_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W:0] count_reg;

  wire [TIME_W-1:0] push_due = s_now + DUE_DELAY - {{(TIME_W - OFFSET_W) {1'b0}}, s_sched_offset};
  wire [ID_W-1:0] head_id = fifo_id_reg[rd_ptr_reg];
  wire due_now = (count_reg != {(PTR_W + 1) {1'b0}}) && (fifo_due_reg[rd_ptr_reg] == s_now);

  // Entries written and moved by a push. The entry of rank r (1 for the
  // newest queued one) goes to 60 r cycles before the new event when it lies
  // closer. Only the start of an early lock finds any, at most its advance
  // closer, and only the four newest can be. The head may be popped in the
  // same cycle, and then its moved due is never read.
  wire [DEPTH-1:0] written;
  wire [DEPTH-1:0] moved;
  wire [DEPTH*TIME_W-1:0] moved_due;

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      localparam [PTR_W-1:0] INDEX = e;
      wire [ PTR_W-1:0] newer = wr_ptr_reg - INDEX - 1'b1;
      wire [TIME_W-1:0] gap = push_due - fifo_due_reg[e];
      reg  [TIME_W-1:0] least;

      always @(*) begin
        case (newer)
          3'd0: least = PERIOD;
          3'd1: least = 2 * PERIOD;
          3'd2: least = 3 * PERIOD;
          default: least = 4 * PERIOD;
        endcase
      end

      assign written[e] = s_sched_valid & (wr_ptr_reg == INDEX);
      assign moved[e] = s_sched_valid & ({1'b0, newer} < count_reg) & (newer < 3'd4) & (gap < least);
      assign moved_due[e*TIME_W+:TIME_W] = push_due - least;
    end
  endgenerate

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (written[i]) begin
        fifo_id_reg[i]  <= s_sched_id;
        fifo_due_reg[i] <= push_due;
      end else if (moved[i]) begin
        fifo_due_reg[i] <= moved_due[i*TIME_W+:TIME_W];
      end
    end
  end

  // A moved event's instance beats come up to 7 cycles after its due cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_moved_reg <= {DEPTH{1'b0}};
    end else begin
      fifo_moved_reg <= (fifo_moved_reg | moved) & ~written;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (s_sched_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (due_now) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{PTR_W{1'b0}}, s_sched_valid} - {{PTR_W{1'b0}}, due_now};
    end
  end

  // Input register. Every beat is compared with two ids, that of the due
  // event for a beat 0 and that of the event in progress for any later beat,
  // and the start picks one of the two results a cycle later.
  reg  [N_STREAMS*DATA_W-1:0] cand_data_reg;
  reg  [N_STREAMS*USER_W-1:0] cand_user_reg;
  reg  [       N_STREAMS-1:0] cand_valid_reg;
  reg  [       N_STREAMS-1:0] match_reg;
  reg  [       N_STREAMS-1:0] same_reg;
  reg                         due_reg;
  reg                         skip_reg;
  reg                         due_moved_reg;
  reg  [            ID_W-1:0] due_id_reg;
  reg                         any_valid_reg;
  reg                         settle_reg;
  reg  [            ID_W-1:0] id_reg;

  wire                        start = due_reg & ~skip_reg;
  wire [            ID_W-1:0] event_id = start ? due_id_reg : id_reg;
  wire [       N_STREAMS-1:0] in_match;
  wire [       N_STREAMS-1:0] in_same;

  genvar p;
  generate
    for (p = 0; p < N_STREAMS; p = p + 1) begin : g_match
      wire [ID_W-1:0] in_id = s_cand_tuser[p*USER_W+:ID_W];
      assign in_match[p] = s_cand_tvalid[p] & (in_id == head_id);
      assign in_same[p]  = s_cand_tvalid[p] & (in_id == event_id);
    end
  endgenerate

  always @(posedge clk) begin
    cand_data_reg <= s_cand_tdata;
    cand_user_reg <= s_cand_tuser;
    due_id_reg    <= head_id;
    id_reg        <= event_id;
  end

  // The instances leave reset one cycle after us, so after a one-cycle rst_n
  // the last beat they sent before it arrives in our first cycle out of
  // reset. The lane counts as valid until that beat has passed, so it is no
  // rise and no order error.
  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= {N_STREAMS{1'b0}};
      match_reg      <= {N_STREAMS{1'b0}};
      same_reg       <= {N_STREAMS{1'b0}};
      due_reg        <= 1'b0;
      any_valid_reg  <= 1'b1;
      settle_reg     <= 1'b1;
    end else begin
      cand_valid_reg <= s_cand_tvalid;
      match_reg      <= in_match;
      same_reg       <= in_same;
      due_reg        <= due_now;
      any_valid_reg  <= settle_reg | (|cand_valid_reg);
      settle_reg     <= 1'b0;
    end
  end

  // Event in progress
  reg                          busy_reg;
  reg  [           BEAT_W-1:0] beat_reg;
  reg  [        N_STREAMS-1:0] stream_ok_reg;
  reg                          order_seen_reg;
  reg  [N_STREAMS*FLAGS_W-1:0] flags_reg;

  wire                         all_match = &match_reg;
  wire                         active = start | busy_reg;
  wire [           BEAT_W-1:0] beat = start ? {BEAT_W{1'b0}} : beat_reg;
  wire [        N_STREAMS-1:0] kept = stream_ok_reg & same_reg;
  wire [        N_STREAMS-1:0] forward = start ? {N_STREAMS{all_match}} : kept;
  wire [        N_STREAMS-1:0] stream_ok = forward & cand_valid_reg & {N_STREAMS{active}};
  wire                         drop = active & ~&stream_ok;
  wire                         rise = (|cand_valid_reg) & ~any_valid_reg;
  reg  [                  2:0] excuse_reg;
  wire                         excused = (due_reg & due_moved_reg) | (excuse_reg != 3'd0);
  wire [        N_STREAMS-1:0] changed = stream_ok_reg & cand_valid_reg & ~same_reg;
  wire                         id_change = busy_reg & (|changed);

  // beat_reg counts on past the last beat and holds at 59, which gives the
  // cycles since the last start. A due event is skipped when its start would
  // come under 60 cycles after that one.
  wire                         spaced = (beat_reg == SPACED) & ~start;

  // An event is counted once, at its first null beat, whether it is null from
  // beat 0 or cut short later. A stream that stops is not an order error,
  // because a reset of the instance stops it too. A stream that goes on with
  // another id is one order error per event. A skipped event counts in the
  // cycle it would have started, and the instance burst that rises then is
  // dropped without an order error. So is the late burst of a moved event,
  // which the instance still sends on its old schedule.
  assign m_subst = (drop & (start | &stream_ok_reg)) | skip_reg;
  assign m_order_error = start ? ((|cand_valid_reg) & ~all_match & ~due_moved_reg) :
      ((rise & ~skip_reg & ~excused) | (id_change & ~order_seen_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= 1'b0;
      beat_reg       <= SPACED;
      skip_reg       <= 1'b0;
      due_moved_reg  <= 1'b0;
      excuse_reg     <= 3'd0;
      stream_ok_reg  <= {N_STREAMS{1'b0}};
      order_seen_reg <= 1'b0;
    end else begin
      busy_reg <= active & (beat != LAST_BEAT);
      if (active) begin
        beat_reg <= beat + 1'b1;
      end else if (beat_reg != SPACED) begin
        beat_reg <= beat_reg + 1'b1;
      end
      skip_reg      <= due_now & ~spaced;
      due_moved_reg <= due_now & fifo_moved_reg[rd_ptr_reg];
      if (due_reg && due_moved_reg) begin
        excuse_reg <= 3'd7;
      end else if (excuse_reg != 3'd0) begin
        excuse_reg <= excuse_reg - 1'b1;
      end
      stream_ok_reg  <= stream_ok;
      order_seen_reg <= ~start & (order_seen_reg | id_change);
    end
  end

  // Output register per stream
  reg [N_STREAMS*DATA_W-1:0] out_data_reg;
  reg [N_STREAMS*USER_W-1:0] out_user_reg;
  reg [       N_STREAMS-1:0] out_valid_reg;
  reg [       N_STREAMS-1:0] out_last_reg;

  generate
    for (p = 0; p < N_STREAMS; p = p + 1) begin : g_stream
      wire [USER_W-1:0] user = cand_user_reg[p*USER_W+:USER_W];
      wire [FLAGS_W-1:0] null_flags = (start ? {FLAGS_W{1'b0}} : flags_reg[p*FLAGS_W+:FLAGS_W]) |
                                      SUBST_FLAGS;

      always @(posedge clk) begin
        if (stream_ok[p]) begin
          flags_reg[p*FLAGS_W+:FLAGS_W]  <= user[`BRM_TUSER_FLAGS];
          out_data_reg[p*DATA_W+:DATA_W] <= cand_data_reg[p*DATA_W+:DATA_W];
          out_user_reg[p*USER_W+:USER_W] <= user;
        end else begin
          if (start) begin
            flags_reg[p*FLAGS_W+:FLAGS_W] <= {FLAGS_W{1'b0}};
          end
          out_data_reg[p*DATA_W+:DATA_W] <= {DATA_W{1'b0}};
          out_user_reg[p*USER_W+:USER_W] <= active ? {null_flags, event_id} : {USER_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          out_valid_reg[p] <= 1'b0;
          out_last_reg[p]  <= 1'b0;
        end else begin
          out_valid_reg[p] <= active;
          out_last_reg[p]  <= active & (beat == LAST_BEAT);
        end
      end
    end
  endgenerate

  assign m_cand_tdata  = out_data_reg;
  assign m_cand_tuser  = out_user_reg;
  assign m_cand_tvalid = out_valid_reg;
  assign m_cand_tlast  = out_last_reg;

endmodule
