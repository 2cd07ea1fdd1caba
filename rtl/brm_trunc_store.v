`include "brm_defs.vh"

// Truncating store of one region and object type. The ranked list keeps the
// best CAP objects of the filling event. A bundle is registered as it arrives
// and merged in the next cycle, where every list place takes the object of its
// new rank, while the counts, the hand-over and the late drops are decided in
// the arrival cycle, so a hand-over takes the merge output. A completed list
// moves to a two-bank FIFO of closed events, shown at the close until popped,
// and an event that has not completed by its close is handed over as it is,
// flagged as an overrun, and the rest of it is dropped and counted on
// m_late_drops a cycle after it arrives.
module brm_trunc_store #(
    parameter integer CAP   = `BRM_CAP_TRK,
    parameter integer CNT_W = 5,
    parameter integer N_IN  = `BRM_CONC_TRK
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [            N_IN-1:0] s_valid,
    input  wire [N_IN*`BRM_ROBJ_W-1:0] s_data,
    input  wire                        s_complete,
    output wire                        m_full,
    input  wire                        s_close,
    input  wire                        s_bank_pop,
    output wire [ CAP*`BRM_ROBJ_W-1:0] m_bank,
    output wire [           CNT_W-1:0] m_bank_cnt,
    output wire [     `BRM_DROP_W-1:0] m_drops,
    output wire                        m_overrun_next,
    output wire [     `BRM_LATE_W-1:0] m_late_drops
);

  localparam integer W = `BRM_ROBJ_W;
  localparam integer LIST_W = CAP * W;
  localparam integer KEY_W = `BRM_PT_W + `BRM_KEY_W;
  localparam integer KEY_LSB = `BRM_PAYLOAD_W;
  localparam integer RANK_W = CNT_W + 1;
  localparam integer DROP_W = `BRM_DROP_W;
  localparam [CNT_W-1:0] CAP_CNT = CAP[CNT_W-1:0];
  localparam [RANK_W-1:0] CAP_RANK = CAP[RANK_W-1:0];
  localparam [DROP_W-1:0] DROP_MAX = {DROP_W{1'b1}};
  localparam integer LATE_W = `BRM_LATE_W;

  // A lower tie-break key wins a tie, so it is inverted below the pT
  function automatic [KEY_W-1:0] rank_key;
    input [`BRM_PT_W-1:0] pt;
    input [`BRM_KEY_W-1:0] key;
    begin
      rank_key = {pt, ~key};
    end
  endfunction

  // Filling list, one bundle behind the counts
  reg     [   LIST_W-1:0] list_reg;
  reg     [    CNT_W-1:0] count_reg;
  reg     [   DROP_W-1:0] arrivals_reg;

  // Closed banks, bank 0 is the head
  reg     [   LIST_W-1:0] bank0_reg;
  reg     [   LIST_W-1:0] bank1_reg;
  reg     [    CNT_W-1:0] bank0_cnt_reg;
  reg     [    CNT_W-1:0] bank1_cnt_reg;
  reg     [   DROP_W-1:0] bank0_drops_reg;
  reg     [   DROP_W-1:0] bank1_drops_reg;
  reg                     bank0_overrun_reg;
  reg                     bank1_overrun_reg;
  reg     [          1:0] banks_reg;
  reg                     shown_reg;

  // Force-closed events still to complete
  reg     [          1:0] owed_reg;

  // Bank hand-over
  wire                    owing = owed_reg != 2'd0;
  wire                    push_normal = s_complete && !owing;
  wire                    unshown = (banks_reg > {1'b0, shown_reg}) || push_normal;
  wire                    force_close = s_close && !unshown;
  wire                    pop = shown_reg && (s_bank_pop || s_close);
  wire                    push = push_normal || force_close;
  wire    [          1:0] owed_after = owed_reg - {1'b0, s_complete && owing};
  wire                    drop_bundle = force_close || (owed_after != 2'd0);
  wire                    restart = s_complete || force_close;

  wire    [   DROP_W-1:0] push_drops = arrivals_reg - {{(DROP_W - CNT_W) {1'b0}}, count_reg};
  wire    [          1:0] banks_after_pop = banks_reg - {1'b0, pop};

  // Arrival cycle
  // beats[j*N_IN+k] is set when object k of the bundle ranks above object j.
  reg     [    CNT_W-1:0] count_base;
  reg     [     N_IN-1:0] new_ok;
  reg     [N_IN*N_IN-1:0] beats;
  reg     [    CNT_W-1:0] count_next;
  reg     [   DROP_W-1:0] arrivals_next;
  reg     [   RANK_W-1:0] new_count;
  reg     [     DROP_W:0] arrivals_sum;
  integer                 a;
  integer                 b;

  always @* begin
    count_base = restart ? {CNT_W{1'b0}} : count_reg;
    for (a = 0; a < N_IN; a = a + 1) new_ok[a] = s_valid[a] && !drop_bundle;

    for (a = 0; a < N_IN; a = a + 1) begin
      for (b = 0; b < N_IN; b = b + 1) begin
        beats[a*N_IN+b] = (b != a) &&
            (rank_key(s_data[b*W+:`BRM_PT_W], s_data[b*W+KEY_LSB+:`BRM_KEY_W]) >
             rank_key(s_data[a*W+:`BRM_PT_W], s_data[a*W+KEY_LSB+:`BRM_KEY_W]));
      end
    end

    new_count = {1'b0, count_base};
    for (a = 0; a < N_IN; a = a + 1) begin
      if (new_ok[a]) new_count = new_count + 1'b1;
    end
    count_next   = (new_count > CAP_RANK) ? CAP_CNT : new_count[CNT_W-1:0];

    arrivals_sum = {1'b0, (restart ? {DROP_W{1'b0}} : arrivals_reg)};
    for (a = 0; a < N_IN; a = a + 1) begin
      if (new_ok[a]) arrivals_sum = arrivals_sum + 1'b1;
    end
    arrivals_next = arrivals_sum[DROP_W] ? DROP_MAX : arrivals_sum[DROP_W-1:0];
  end

  // Registered bundle
  reg [     N_IN-1:0] merge_ok_reg;
  reg [   N_IN*W-1:0] merge_data_reg;
  reg [N_IN*N_IN-1:0] merge_beats_reg;
  reg [    CNT_W-1:0] merge_base_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_ok_reg   <= {N_IN{1'b0}};
      merge_base_reg <= {CNT_W{1'b0}};
    end else begin
      merge_ok_reg   <= new_ok;
      merge_base_reg <= count_base;
    end
  end

  always @(posedge clk) begin
    merge_data_reg  <= s_data;
    merge_beats_reg <= beats;
  end

  // Merge cycle
  reg     [        CAP-1:0] base_valid;
  reg     [   CAP*N_IN-1:0] new_above;
  reg     [N_IN*RANK_W-1:0] new_rank;
  reg     [     LIST_W-1:0] list_merged;
  reg     [     RANK_W-1:0] shift;
  reg     [     RANK_W-1:0] rank;
  reg     [          W-1:0] place;
  reg     [     RANK_W-1:0] p_rank;
  reg     [     RANK_W-1:0] i_rank;
  integer                   i;
  integer                   j;
  integer                   k;
  integer                   p;

  always @* begin
    for (i = 0; i < CAP; i = i + 1) base_valid[i] = i[CNT_W-1:0] < merge_base_reg;

    // One compare layer
    for (i = 0; i < CAP; i = i + 1) begin
      for (j = 0; j < N_IN; j = j + 1) begin
        new_above[i*N_IN+j] =
            rank_key(merge_data_reg[j*W+:`BRM_PT_W], merge_data_reg[j*W+KEY_LSB+:`BRM_KEY_W]) >
            rank_key(list_reg[i*W+:`BRM_PT_W], list_reg[i*W+KEY_LSB+:`BRM_KEY_W]);
      end
    end

    // Rank of each new object
    for (j = 0; j < N_IN; j = j + 1) begin
      rank = {RANK_W{1'b0}};
      for (i = 0; i < CAP; i = i + 1) begin
        if (base_valid[i] && !new_above[i*N_IN+j]) rank = rank + 1'b1;
      end
      for (k = 0; k < N_IN; k = k + 1) begin
        if (merge_ok_reg[k] && merge_beats_reg[j*N_IN+k]) rank = rank + 1'b1;
      end
      new_rank[j*RANK_W+:RANK_W] = rank;
    end

    // Every place takes the entry or new object of its rank
    list_merged = {LIST_W{1'b0}};
    p_rank = {RANK_W{1'b0}};
    for (p = 0; p < CAP; p = p + 1) begin
      place  = {W{1'b0}};
      i_rank = {RANK_W{1'b0}};
      for (i = 0; i < CAP; i = i + 1) begin
        if ((i <= p) && (i + N_IN >= p)) begin
          shift = {RANK_W{1'b0}};
          for (j = 0; j < N_IN; j = j + 1) begin
            if (merge_ok_reg[j] && new_above[i*N_IN+j]) shift = shift + 1'b1;
          end
          if (base_valid[i] && (shift == p_rank - i_rank)) place = place | list_reg[i*W+:W];
        end
        i_rank = i_rank + 1'b1;
      end
      for (j = 0; j < N_IN; j = j + 1) begin
        if (merge_ok_reg[j] && (new_rank[j*RANK_W+:RANK_W] == p_rank))
          place = place | merge_data_reg[j*W+:W];
      end
      p_rank = p_rank + 1'b1;
      list_merged[p*W+:W] = place;
    end
  end

  // Late objects of force-closed events
  reg     [LATE_W-1:0] late_next;
  reg     [LATE_W-1:0] late_reg;
  integer              n;

  always @* begin
    late_next = {LATE_W{1'b0}};
    for (n = 0; n < N_IN; n = n + 1) begin
      if (s_valid[n] && drop_bundle) late_next = late_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      late_reg <= {LATE_W{1'b0}};
    end else begin
      late_reg <= late_next;
    end
  end

  // List and bank FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg    <= {CNT_W{1'b0}};
      arrivals_reg <= {DROP_W{1'b0}};
      banks_reg    <= 2'd0;
      shown_reg    <= 1'b0;
      owed_reg     <= 2'd0;
    end else begin
      count_reg    <= count_next;
      arrivals_reg <= arrivals_next;
      banks_reg    <= banks_after_pop + {1'b0, push};
      shown_reg    <= s_close || (shown_reg && !pop);
      owed_reg     <= (owed_after == 2'd3) ? owed_after : owed_after + {1'b0, force_close};
    end
  end

  // The head's overrun flag goes out as its next value, so that the regionizer
  // can register the OR of its three stores in the cycle the flags change.
  wire bank0_overrun_next = (push && (banks_after_pop == 2'd0)) ? force_close :
      pop ? bank1_overrun_reg : bank0_overrun_reg;

  always @(posedge clk) begin
    list_reg <= list_merged;
    bank0_overrun_reg <= bank0_overrun_next;

    if (pop) begin
      bank0_reg       <= bank1_reg;
      bank0_cnt_reg   <= bank1_cnt_reg;
      bank0_drops_reg <= bank1_drops_reg;
    end
    if (push && (banks_after_pop == 2'd0)) begin
      bank0_reg       <= list_merged;
      bank0_cnt_reg   <= count_reg;
      bank0_drops_reg <= push_drops;
    end
    if (push && (banks_after_pop == 2'd1)) begin
      bank1_reg         <= list_merged;
      bank1_cnt_reg     <= count_reg;
      bank1_drops_reg   <= push_drops;
      bank1_overrun_reg <= force_close;
    end
  end

  assign m_full         = ({1'b0, banks_reg} + {2'b00, push_normal}) >= 3'd2;
  assign m_bank         = bank0_reg;
  assign m_bank_cnt     = bank0_cnt_reg;
  assign m_drops        = bank0_drops_reg;
  assign m_overrun_next = bank0_overrun_next;
  assign m_late_drops   = late_reg;

endmodule
