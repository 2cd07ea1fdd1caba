`include "brm_defs.vh"

// Candidate banks of the object lane. Events take the two banks in turn, and
// a bank holds its event from the capture through the jet and tau cone steps
// to the jet sum feed. Each bank is a shift register of 48 rows of six
// candidates that shifts rows in at the head during the capture and out at
// the tail during the feed, with one shift per cycle serving both when the
// next capture into the bank begins before its feed has ended.
module brm_object_capture #(
    parameter N_STREAMS = 6,
    parameter N_BEATS   = 48
) (
    input  wire                                            clk,
    input  wire                                            rst_n,
    // Beats, TLAST and the id are taken from stream 0 alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               N_STREAMS*`BRM_DATA_W-1:0] s_cand_tdata,
    input  wire [                           N_STREAMS-1:0] s_cand_tvalid,
    input  wire [                           N_STREAMS-1:0] s_cand_tlast,
    input  wire [              N_STREAMS*`BRM_TUSER_W-1:0] s_cand_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                      `BRM_JET_CFG_W-1:0] s_jet_cfg0,
    input  wire [                      `BRM_JET_CFG_W-1:0] s_jet_cfg1,
    input  wire [                      `BRM_TAU_CFG_W-1:0] s_tau_cfg0,
    input  wire [                      `BRM_TAU_CFG_W-1:0] s_tau_cfg1,
    input  wire                                            s_join_valid,
    input  wire [                   N_STREAMS*N_BEATS-1:0] s_join,
    input  wire [                    `BRM_JET_INDEX_W-1:0] s_join_index,
    input  wire                                            s_feed_start,
    output wire                                            m_cone_start,
    output wire [                           `BRM_ID_W-1:0] m_cone_id,
    output wire [                    `BRM_JET_FLAGS_W-1:0] m_cone_flags,
    output wire [                      `BRM_JET_CFG_W-1:0] m_cone_cfg,
    output wire [                      `BRM_TAU_CFG_W-1:0] m_cone_tau_cfg,
    output wire [N_STREAMS*N_BEATS*`BRM_JET_CAND_PT_W-1:0] m_cone_pt,
    output wire [        N_STREAMS*N_BEATS*`BRM_ETA_W-1:0] m_cone_eta,
    output wire [        N_STREAMS*N_BEATS*`BRM_PHI_W-1:0] m_cone_phi,
    output wire [       N_STREAMS*N_BEATS*`BRM_TYPE_W-1:0] m_cone_type,
    output wire [                   N_STREAMS*N_BEATS-1:0] m_cone_charge,
    output wire [                   N_STREAMS*N_BEATS-1:0] m_cone_free,
    output wire                                            m_feed_valid,
    output wire [        N_STREAMS*`BRM_JET_CAND_PT_W-1:0] m_feed_pt,
    output wire [                N_STREAMS*`BRM_ETA_W-1:0] m_feed_eta,
    output wire [                N_STREAMS*`BRM_PHI_W-1:0] m_feed_phi,
    output wire [                           N_STREAMS-1:0] m_feed_joined,
    output wire [          N_STREAMS*`BRM_JET_INDEX_W-1:0] m_feed_index
);

  localparam N = N_STREAMS * N_BEATS;
  localparam DATA_W = `BRM_DATA_W;
  localparam USER_W = `BRM_TUSER_W;
  localparam PT_W = `BRM_JET_CAND_PT_W;
  localparam ETA_W = `BRM_ETA_W;
  localparam PHI_W = `BRM_PHI_W;
  localparam INDEX_W = `BRM_JET_INDEX_W;
  localparam ID_W = `BRM_ID_W;
  localparam FLAGS_W = `BRM_JET_FLAGS_W;
  localparam CFG_W = `BRM_JET_CFG_W;
  localparam TAU_CFG_W = `BRM_TAU_CFG_W;
  localparam TYPE_W = `BRM_TYPE_W;
  localparam FLAGS_LSB = 32;
  localparam PARITY_BIT = FLAGS_LSB + `BRM_FLAG_EPOCH;
  localparam ETA_LSB = PT_W;
  localparam PHI_LSB = PT_W + ETA_W;
  localparam TYPE_LSB = PT_W + ETA_W + PHI_W;
  localparam CHARGE_BIT = TYPE_LSB + TYPE_W;
  localparam ROW_W = 6;
  localparam [ROW_W-1:0] LAST_ROW = N_BEATS - 1;

  // Bank states, one-hot
  localparam STATE_W = 4;
  localparam IDLE = 0;
  localparam CAPTURE = 1;
  localparam CONE = 2;
  localparam SUM = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 1 << IDLE;
  localparam [STATE_W-1:0] STATE_CAPTURE = 1 << CAPTURE;
  localparam [STATE_W-1:0] STATE_CONE = 1 << CONE;
  localparam [STATE_W-1:0] STATE_SUM = 1 << SUM;

  // Event detection
  reg  prev_valid_reg;
  reg  prev_last_reg;
  reg  next_bank_reg;

  wire beat_valid = s_cand_tvalid[0];
  wire event_start = beat_valid & (~prev_valid_reg | prev_last_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_reg <= 1'b0;
      prev_last_reg  <= 1'b0;
      next_bank_reg  <= 1'b0;
    end else begin
      prev_valid_reg <= beat_valid;
      prev_last_reg  <= beat_valid & s_cand_tlast[0];
      if (event_start) begin
        next_bank_reg <= ~next_bank_reg;
      end
    end
  end

  // Beat flags and configuration
  reg     [FLAGS_W-1:0] beat_flags;
  integer               stream;

  always @(*) begin
    beat_flags = {FLAGS_W{1'b0}};
    for (stream = 0; stream < N_STREAMS; stream = stream + 1) begin
      beat_flags = beat_flags | s_cand_tuser[stream*USER_W+FLAGS_LSB+:FLAGS_W];
    end
  end

  wire [    CFG_W-1:0] event_cfg = s_cand_tuser[PARITY_BIT] ? s_jet_cfg1 : s_jet_cfg0;
  wire [TAU_CFG_W-1:0] event_tau_cfg = s_cand_tuser[PARITY_BIT] ? s_tau_cfg1 : s_tau_cfg0;

  // Capture beat count, one capture at a time
  reg  [    ROW_W-1:0] beat_reg;
  wire                 capture_last = beat_valid & ~event_start & (beat_reg == LAST_ROW);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {ROW_W{1'b0}};
    end else if (event_start) begin
      beat_reg <= {{(ROW_W - 1) {1'b0}}, 1'b1};
    end else if (beat_valid) begin
      beat_reg <= capture_last ? {ROW_W{1'b0}} : beat_reg + 1'b1;
    end
  end

  // Cone start, two cycles after the last beat
  reg cone_begin_reg;
  reg cone_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cone_begin_reg <= 1'b0;
      cone_start_reg <= 1'b0;
    end else begin
      cone_begin_reg <= capture_last;
      cone_start_reg <= cone_begin_reg;
    end
  end

  // Feeds run in event order, so the feed bank just alternates
  reg feed_busy_reg;
  reg feed_bank_reg;
  reg [ROW_W-1:0] feed_row_reg;

  wire feed_valid = s_feed_start | feed_busy_reg;
  wire feed_last = feed_valid & (feed_row_reg == LAST_ROW);

  always @(posedge clk) begin
    if (!rst_n) begin
      feed_busy_reg <= 1'b0;
      feed_bank_reg <= 1'b0;
      feed_row_reg  <= {ROW_W{1'b0}};
    end else begin
      feed_busy_reg <= feed_valid & ~feed_last;
      if (feed_last) begin
        feed_bank_reg <= ~feed_bank_reg;
      end
      if (feed_valid) begin
        feed_row_reg <= feed_last ? {ROW_W{1'b0}} : feed_row_reg + 1'b1;
      end
    end
  end

  // Banks
  wire [          2*STATE_W-1:0] bank_state;
  wire [           2*N*PT_W-1:0] bank_pt;
  wire [          2*N*ETA_W-1:0] bank_eta;
  wire [          2*N*PHI_W-1:0] bank_phi;
  wire [                2*N-1:0] bank_free;
  wire [2*N_STREAMS*INDEX_W-1:0] bank_tail_index;
  wire [             2*ID_W-1:0] bank_id;
  wire [          2*FLAGS_W-1:0] bank_flags;
  wire [            2*CFG_W-1:0] bank_cfg;
  wire [        2*TAU_CFG_W-1:0] bank_tau_cfg;
  wire [         2*N*TYPE_W-1:0] bank_type;
  wire [                2*N-1:0] bank_charge;

  genvar b;
  genvar p;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      reg  [  STATE_W-1:0] state_reg;
      reg  [  STATE_W-1:0] state_next;
      reg  [   N*PT_W-1:0] pt_reg;
      reg  [  N*ETA_W-1:0] eta_reg;
      reg  [  N*PHI_W-1:0] phi_reg;
      reg  [ N*TYPE_W-1:0] type_reg;
      reg  [        N-1:0] charge_reg;
      reg  [        N-1:0] free_reg;
      reg  [N*INDEX_W-1:0] index_reg;
      reg  [     ID_W-1:0] id_reg;
      reg  [  FLAGS_W-1:0] flags_reg;
      reg  [    CFG_W-1:0] cfg_reg;
      reg  [TAU_CFG_W-1:0] tau_cfg_reg;

      wire                 take = event_start & (next_bank_reg == b);
      wire                 shift_in = beat_valid & (take | state_reg[CAPTURE]);
      wire                 shift_out = feed_valid & (feed_bank_reg == b);
      wire                 shift = shift_in | shift_out;
      wire                 join_write = s_join_valid & state_reg[CONE];

      always @(*) begin
        state_next = state_reg;
        if (take) begin
          state_next = STATE_CAPTURE;
        end else if (state_reg[CAPTURE] & capture_last) begin
          state_next = STATE_CONE;
        end else if (state_reg[CONE] & s_feed_start) begin
          state_next = STATE_SUM;
        end else if (state_reg[SUM] & shift_out & feed_last) begin
          state_next = STATE_IDLE;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg <= STATE_IDLE;
        end else begin
          state_reg <= state_next;
        end
      end

      // Event context
      always @(posedge clk) begin
        if (take) begin
          id_reg      <= s_cand_tuser[ID_W-1:0];
          cfg_reg     <= event_cfg;
          tau_cfg_reg <= event_tau_cfg;
          flags_reg   <= beat_flags;
        end else if (shift_in) begin
          flags_reg <= flags_reg | beat_flags;
        end
      end

      // Rows enter at the top of each stream's segment and leave at the
      // bottom, so row t of stream p sits at candidate 48p + t once the
      // capture is complete. A shift for the feed alone pulls an idle word in
      // at the top, which the next capture pushes out before it is read.
      for (p = 0; p < N_STREAMS; p = p + 1) begin : g_stream
        localparam BASE = p * N_BEATS;
        wire [PT_W-1:0] in_pt = s_cand_tdata[p*DATA_W+:PT_W];
        wire [ETA_W-1:0] in_eta = s_cand_tdata[p*DATA_W+ETA_LSB+:ETA_W];
        wire [PHI_W-1:0] in_phi = s_cand_tdata[p*DATA_W+PHI_LSB+:PHI_W];
        wire [TYPE_W-1:0] in_type = s_cand_tdata[p*DATA_W+TYPE_LSB+:TYPE_W];
        wire in_charge = s_cand_tdata[p*DATA_W+CHARGE_BIT];
        wire in_free = |in_pt;
        integer t;

        always @(posedge clk) begin
          if (shift) begin
            pt_reg[BASE*PT_W+:N_BEATS*PT_W] <= {in_pt, pt_reg[(BASE+1)*PT_W+:(N_BEATS-1)*PT_W]};
            eta_reg[BASE*ETA_W+:N_BEATS*ETA_W] <= {
              in_eta, eta_reg[(BASE+1)*ETA_W+:(N_BEATS-1)*ETA_W]
            };
            phi_reg[BASE*PHI_W+:N_BEATS*PHI_W] <= {
              in_phi, phi_reg[(BASE+1)*PHI_W+:(N_BEATS-1)*PHI_W]
            };
            type_reg[BASE*TYPE_W+:N_BEATS*TYPE_W] <= {
              in_type, type_reg[(BASE+1)*TYPE_W+:(N_BEATS-1)*TYPE_W]
            };
            charge_reg[BASE+:N_BEATS] <= {in_charge, charge_reg[BASE+1+:N_BEATS-1]};
          end
        end

        assign bank_tail_index[(b*N_STREAMS+p)*INDEX_W+:INDEX_W] = index_reg[BASE*INDEX_W+:INDEX_W];

        // Free bits and jet index
        always @(posedge clk) begin
          if (shift) begin
            free_reg[BASE+:N_BEATS] <= {in_free, free_reg[BASE+1+:N_BEATS-1]};
            index_reg[BASE*INDEX_W+:N_BEATS*INDEX_W] <= {
              {INDEX_W{1'b0}}, index_reg[(BASE+1)*INDEX_W+:(N_BEATS-1)*INDEX_W]
            };
          end else if (join_write) begin
            free_reg[BASE+:N_BEATS] <= free_reg[BASE+:N_BEATS] & ~s_join[BASE+:N_BEATS];
            for (t = 0; t < N_BEATS; t = t + 1) begin
              if (s_join[BASE+t]) begin
                index_reg[(BASE+t)*INDEX_W+:INDEX_W] <= s_join_index;
              end
            end
          end
        end
      end

      assign bank_state[b*STATE_W+:STATE_W] = state_reg;
      assign bank_pt[b*N*PT_W+:N*PT_W] = pt_reg;
      assign bank_eta[b*N*ETA_W+:N*ETA_W] = eta_reg;
      assign bank_phi[b*N*PHI_W+:N*PHI_W] = phi_reg;
      assign bank_free[b*N+:N] = free_reg;
      assign bank_id[b*ID_W+:ID_W] = id_reg;
      assign bank_flags[b*FLAGS_W+:FLAGS_W] = flags_reg;
      assign bank_cfg[b*CFG_W+:CFG_W] = cfg_reg;
      assign bank_tau_cfg[b*TAU_CFG_W+:TAU_CFG_W] = tau_cfg_reg;
      assign bank_type[b*N*TYPE_W+:N*TYPE_W] = type_reg;
      assign bank_charge[b*N+:N] = charge_reg;
    end
  endgenerate

  // Cone side, the bank in its cone steps
  wire cone_bank = bank_state[STATE_W+CONE];

  assign m_cone_start = cone_start_reg;
  assign m_cone_id = cone_bank ? bank_id[ID_W+:ID_W] : bank_id[0+:ID_W];
  assign m_cone_flags = cone_bank ? bank_flags[FLAGS_W+:FLAGS_W] : bank_flags[0+:FLAGS_W];
  assign m_cone_cfg = cone_bank ? bank_cfg[CFG_W+:CFG_W] : bank_cfg[0+:CFG_W];
  assign m_cone_pt = cone_bank ? bank_pt[N*PT_W+:N*PT_W] : bank_pt[0+:N*PT_W];
  assign m_cone_eta = cone_bank ? bank_eta[N*ETA_W+:N*ETA_W] : bank_eta[0+:N*ETA_W];
  assign m_cone_phi = cone_bank ? bank_phi[N*PHI_W+:N*PHI_W] : bank_phi[0+:N*PHI_W];
  assign m_cone_tau_cfg = cone_bank ? bank_tau_cfg[TAU_CFG_W+:TAU_CFG_W] :
      bank_tau_cfg[0+:TAU_CFG_W];
  assign m_cone_type = cone_bank ? bank_type[N*TYPE_W+:N*TYPE_W] : bank_type[0+:N*TYPE_W];
  assign m_cone_charge = cone_bank ? bank_charge[N+:N] : bank_charge[0+:N];
  assign m_cone_free = cone_bank ? bank_free[N+:N] : bank_free[0+:N];

  // Feed side, the tail row of the bank being fed
  assign m_feed_valid = feed_valid;

  generate
    for (p = 0; p < N_STREAMS; p = p + 1) begin : g_feed
      localparam TAIL = p * N_BEATS;
      localparam TAIL1 = N + TAIL;
      localparam INDEX1 = N_STREAMS + p;
      wire [PT_W-1:0] pt = feed_bank_reg ? bank_pt[TAIL1*PT_W+:PT_W] : bank_pt[TAIL*PT_W+:PT_W];
      wire free = feed_bank_reg ? bank_free[TAIL1] : bank_free[TAIL];

      assign m_feed_pt[p*PT_W+:PT_W] = pt;
      assign m_feed_eta[p*ETA_W+:ETA_W] = feed_bank_reg ? bank_eta[TAIL1*ETA_W+:ETA_W] :
          bank_eta[TAIL*ETA_W+:ETA_W];
      assign m_feed_phi[p*PHI_W+:PHI_W] = feed_bank_reg ? bank_phi[TAIL1*PHI_W+:PHI_W] :
          bank_phi[TAIL*PHI_W+:PHI_W];
      assign m_feed_joined[p] = ~free & (|pt);
      assign m_feed_index[p*INDEX_W+:INDEX_W] = feed_bank_reg ?
          bank_tail_index[INDEX1*INDEX_W+:INDEX_W] : bank_tail_index[p*INDEX_W+:INDEX_W];
    end
  endgenerate

endmodule
