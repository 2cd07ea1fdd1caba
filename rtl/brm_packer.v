`include "brm_defs.vh"

// Output packer of one region pipeline. Each sorted region is formatted into
// 16 candidate words and written into a ring of four regions when its sorter
// output appears. On out_start we send the newest region of every slot, slot 0
// first, as 48 beats with the event's TUSER, if its token names the event's
// epoch parity, context and that slot. Any other region, one already read, or
// an event with the error flag goes out as null words.
module brm_packer (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    in_start,
    input  wire [                             5:0] in_tok,
    input  wire [`BRM_N_OUT_CAND*`BRM_WCAND_W-1:0] s_rank,
    input  wire [             `BRM_N_OUT_CAND-1:0] s_rank_valid,
    input  wire                                    out_start,
    input  wire [                  `BRM_CTX_W-1:0] out_ctx,
    input  wire [                   `BRM_ID_W-1:0] out_id,
    input  wire [                `BRM_FLAGS_W-1:0] out_flags,
    output wire [                 `BRM_DATA_W-1:0] m_axis_tdata,
    output wire                                    m_axis_tvalid,
    output wire                                    m_axis_tlast,
    output wire [                `BRM_TUSER_W-1:0] m_axis_tuser
);

  localparam N_OUT = `BRM_N_OUT_CAND;
  localparam WCAND_W = `BRM_WCAND_W;
  localparam DATA_W = `BRM_DATA_W;
  localparam TUSER_W = `BRM_TUSER_W;
  localparam TYPE_W = `BRM_TYPE_W;
  localparam SLOT_W = 2;
  localparam TOK_W = 1 + `BRM_CTX_W + SLOT_W;
  localparam N_SLOTS = `BRM_N_BANDS;
  localparam RING = `BRM_OUT_RING;
  localparam ENTRY_W = 2;
  localparam WORD_W = 56;
  localparam BEATS = `BRM_OUT_BEATS;
  localparam BEAT_W = 6;
  localparam WORD_INDEX_W = 4;
  localparam [BEAT_W-1:0] LAST_BEAT = BEATS - 1;

  // Word formatting
  wire [WORD_W-1:0] region_word[0:N_OUT-1];

  genvar i;
  generate
    for (i = 0; i < N_OUT; i = i + 1) begin : g_format
      /* verilator lint_off UNUSEDSIGNAL */
      // pT, valid, lphi, core and primary are not sent
      wire [WCAND_W-1:0] wcand = s_rank[WCAND_W*i+:WCAND_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [TYPE_W-1:0] cand_type = wcand[`BRM_CAND_TYPE];
      wire tracked = (cand_type == `BRM_TYPE_CHARGED) || (cand_type == `BRM_TYPE_ELECTRON) ||
          (cand_type == `BRM_TYPE_MUON);
      wire [WORD_W-1:0] word;

      assign word[`BRM_OUT_WPT] = wcand[`BRM_WCAND_WPT];
      assign word[`BRM_OUT_ETA] = wcand[`BRM_CAND_ETA];
      assign word[`BRM_OUT_PHI] = wcand[`BRM_CAND_PHI];
      assign word[`BRM_OUT_TYPE] = cand_type;
      assign word[`BRM_OUT_CHARGE] = wcand[`BRM_CAND_CHARGE];
      assign word[`BRM_OUT_Z0W] = tracked ? wcand[`BRM_CAND_Z0] : wcand[`BRM_WCAND_WEIGHT];
      assign region_word[i] = s_rank_valid[i] ? word : {WORD_W{1'b0}};
    end
  endgenerate

  // Ring write, word w of entry e at address 16e + w
  reg     [ WORD_W-1:0] ring_reg                     [0:RING*N_OUT-1];
  reg     [  TOK_W-1:0] entry_tok_reg                [      0:RING-1];
  reg     [   RING-1:0] entry_valid_reg;
  reg     [   RING-1:0] entry_valid_next;
  reg     [ENTRY_W-1:0] write_ptr_reg;
  reg     [ENTRY_W-1:0] last_entry_reg               [   0:N_SLOTS-1];
  wire    [ SLOT_W-1:0] in_slot = in_tok[SLOT_W-1:0];
  integer               j;
  integer               w;

  always @(posedge clk) begin
    if (in_start) begin
      for (w = 0; w < N_OUT; w = w + 1) begin
        ring_reg[{write_ptr_reg, w[WORD_INDEX_W-1:0]}] <= region_word[w];
      end
      entry_tok_reg[write_ptr_reg] <= in_tok;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {ENTRY_W{1'b0}};
      for (j = 0; j < N_SLOTS; j = j + 1) begin
        last_entry_reg[j] <= {ENTRY_W{1'b0}};
      end
    end else if (in_start) begin
      write_ptr_reg           <= write_ptr_reg + 1'b1;
      last_entry_reg[in_slot] <= write_ptr_reg;
    end
  end

  // Read selection at out_start
  reg  [ENTRY_W-1:0] read_entry_reg                           [0:N_SLOTS-1];
  reg  [N_SLOTS-1:0] read_ok_reg;
  wire [N_SLOTS-1:0] slot_fresh;
  wire [N_SLOTS-1:0] slot_ok;
  wire               event_error = out_flags[`BRM_FLAG_ERROR];
  wire               event_epoch = out_flags[`BRM_FLAG_EPOCH];

  generate
    for (i = 0; i < N_SLOTS; i = i + 1) begin : g_slot
      wire [ENTRY_W-1:0] entry = last_entry_reg[i];
      wire [  TOK_W-1:0] tok = entry_tok_reg[entry];
      wire [ SLOT_W-1:0] slot = i;

      assign slot_fresh[i] = entry_valid_reg[entry] && (tok == {event_epoch, out_ctx, slot});
      assign slot_ok[i] = slot_fresh[i] && !event_error;
    end
  endgenerate

  // A region is consumed when its event starts sending, so a later event that
  // misses the region sends nulls instead of repeating it.
  always @(*) begin
    entry_valid_next = entry_valid_reg;
    if (out_start) begin
      for (j = 0; j < N_SLOTS; j = j + 1) begin
        if (slot_fresh[j]) begin
          entry_valid_next[last_entry_reg[j]] = 1'b0;
        end
      end
    end
    if (in_start) begin
      entry_valid_next[write_ptr_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {RING{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
    end
  end

  always @(posedge clk) begin
    if (out_start) begin
      for (j = 0; j < N_SLOTS; j = j + 1) begin
        read_entry_reg[j] <= last_entry_reg[j];
      end
      read_ok_reg <= slot_ok;
    end
  end

  // Beat sequencer
  reg                     sending_reg;
  reg                     sending_next;
  reg  [      BEAT_W-1:0] beat_reg;
  reg  [      BEAT_W-1:0] beat_next;
  reg                     tvalid_reg;
  reg                     tlast_reg;
  reg  [      DATA_W-1:0] tdata_reg;
  reg  [     TUSER_W-1:0] tuser_reg;
  reg  [     TUSER_W-1:0] tuser_hold_reg;

  wire                    beat_active = out_start || sending_reg;
  wire [      BEAT_W-1:0] beat = out_start ? {BEAT_W{1'b0}} : beat_reg;
  wire [      SLOT_W-1:0] beat_slot = beat[BEAT_W-1:WORD_INDEX_W];
  wire [WORD_INDEX_W-1:0] beat_word = beat[WORD_INDEX_W-1:0];
  wire [     ENTRY_W-1:0] beat_entry = out_start ? last_entry_reg[0] : read_entry_reg[beat_slot];
  wire                    beat_ok = out_start ? slot_ok[0] : read_ok_reg[beat_slot];
  wire [      WORD_W-1:0] beat_word_data = ring_reg[{beat_entry, beat_word}];
  wire [     TUSER_W-1:0] beat_tuser = out_start ? {out_flags, out_id} : tuser_hold_reg;

  always @(*) begin
    sending_next = sending_reg;
    beat_next    = beat_reg;
    if (beat_active) begin
      sending_next = beat != LAST_BEAT;
      beat_next    = beat + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sending_reg <= 1'b0;
      beat_reg    <= {BEAT_W{1'b0}};
      tvalid_reg  <= 1'b0;
      tlast_reg   <= 1'b0;
    end else begin
      sending_reg <= sending_next;
      beat_reg    <= beat_next;
      tvalid_reg  <= beat_active;
      tlast_reg   <= beat_active && (beat == LAST_BEAT);
    end
  end

  always @(posedge clk) begin
    if (out_start) begin
      tuser_hold_reg <= {out_flags, out_id};
    end
    if (beat_active) begin
      tdata_reg <= {{(DATA_W - WORD_W) {1'b0}}, beat_ok ? beat_word_data : {WORD_W{1'b0}}};
      tuser_reg <= beat_tuser;
    end else begin
      tdata_reg <= {DATA_W{1'b0}};
      tuser_reg <= {TUSER_W{1'b0}};
    end
  end

  assign m_axis_tdata  = tdata_reg;
  assign m_axis_tvalid = tvalid_reg;
  assign m_axis_tlast  = tlast_reg;
  assign m_axis_tuser  = tuser_reg;

endmodule
