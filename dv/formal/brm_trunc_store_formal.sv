`default_nettype none
// Truncating store proof harness
`include "brm_defs.vh"

module brm_trunc_store_formal #(
    parameter int CAP    = 3,
    parameter int CNT_W  = 2,
    parameter int N_IN   = 4,
    parameter bit RANKS  = 1'b1,
    parameter bit COUNTS = 1'b1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [           N_IN-1:0] s_valid,
    input logic [ N_IN*`BRM_PT_W-1:0] s_pt,
    input logic [N_IN*`BRM_KEY_W-1:0] s_key,
    input logic                       s_complete,
    input logic                       s_close,
    input logic                       s_bank_pop,
    input logic                       watch,
    input logic [      `BRM_PT_W-1:0] watch_pt,
    input logic [     `BRM_KEY_W-1:0] watch_key
);

  localparam int W = `BRM_ROBJ_W;
  localparam int PtW = `BRM_PT_W;
  localparam int KeyW = `BRM_KEY_W;
  localparam int KeyLsb = `BRM_PAYLOAD_W;
  localparam int SumW = `BRM_DROP_W + 1;
  localparam int CountW = KeyW + 1;
  localparam int NumKeys = 1 << KeyW;

  logic [     N_IN*W-1:0] s_data;
  logic [      CAP*W-1:0] m_bank;
  logic [      CNT_W-1:0] m_bank_cnt;
  logic [`BRM_DROP_W-1:0] m_drops;
  logic                   m_overrun_next;
  logic [`BRM_LATE_W-1:0] m_late_drops;
  logic                   m_full;

  // Objects carry only a pT and a key
  always_comb begin
    s_data = '0;
    for (int j = 0; j < N_IN; j++) begin
      s_data[j*W+:PtW] = s_pt[j*PtW+:PtW];
      s_data[j*W+KeyLsb+:KeyW] = s_key[j*KeyW+:KeyW];
    end
  end

  brm_trunc_store #(
      .CAP  (CAP),
      .CNT_W(CNT_W),
      .N_IN (N_IN)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_data        (s_data),
      .s_complete    (s_complete),
      .m_full        (m_full),
      .s_close       (s_close),
      .s_bank_pop    (s_bank_pop),
      .m_bank        (m_bank),
      .m_bank_cnt    (m_bank_cnt),
      .m_drops       (m_drops),
      .m_overrun_next(m_overrun_next),
      .m_late_drops  (m_late_drops)
  );

  // Completions less closes, and the keys of the entering event
  logic                      started = 1'b0;
  logic                      full_q;
  logic signed [        3:0] lead;
  logic        [NumKeys-1:0] keys_seen;
  logic                      empty_report;

  wire signed  [        3:0] lead_complete = lead + 4'(s_complete);
  wire signed  [        3:0] lead_next = lead_complete - 4'(s_close);

  // Watched event, from the completion that starts it to its last late drop
  logic                      watching;
  logic                      closed;
  logic                      completed;
  logic                      reported;
  logic                      forced;
  logic                      report_now;
  logic                      late_pending;
  logic                      watch_seen;
  logic signed [        3:0] closes_before;
  logic        [ CountW-1:0] entered;
  logic        [ CountW-1:0] late_in;
  logic        [   SumW-1:0] late_out;
  logic        [ CountW-1:0] ranked_above;
  logic        [   SumW-1:0] kept_and_dropped;

  wire                       start = watch && !watching && s_complete;
  wire                       active = start || watching;
  wire signed  [        3:0] remaining = start ? lead_complete : closes_before;
  wire                       was_closed = start ? lead_complete < 0 : closed;
  wire                       completing = watching && !completed && s_complete;
  wire                       in_event = start || (watching && !completed && !s_complete);
  wire                       closing = active && !was_closed && s_close && remaining == 0;
  wire                       late_now = was_closed || closing;
  wire                       settled = watching && completed && reported && !late_pending;

  // Arrivals of this cycle
  logic        [ CountW-1:0] arrivals;
  logic        [ CountW-1:0] arrivals_above;
  logic                      arrival_watched;
  logic        [NumKeys-1:0] arriving_keys;
  logic        [    CAP-1:0] place_above;
  logic        [    CAP-1:0] place_watched;
  logic                      watched_at_rank;

  always_comb begin
    arrivals = '0;
    arrivals_above = '0;
    arrival_watched = 1'b0;
    arriving_keys = '0;
    for (int j = 0; j < N_IN; j++) begin
      if (s_valid[j]) begin
        arrivals = arrivals + 1'b1;
        arriving_keys[s_key[j*KeyW+:KeyW]] = 1'b1;
        if (s_pt[j*PtW+:PtW] > watch_pt ||
            (s_pt[j*PtW+:PtW] == watch_pt && s_key[j*KeyW+:KeyW] < watch_key))
          arrivals_above = arrivals_above + 1'b1;
        if (s_key[j*KeyW+:KeyW] == watch_key) arrival_watched = 1'b1;
      end
    end
    watched_at_rank = 1'b0;
    for (int p = 0; p < CAP; p++) begin
      place_above[p] = m_bank[p*W+:PtW] > watch_pt ||
          (m_bank[p*W+:PtW] == watch_pt && m_bank[p*W+KeyLsb+:KeyW] < watch_key);
      place_watched[p] = m_bank[p*W+:PtW] == watch_pt && m_bank[p*W+KeyLsb+:KeyW] == watch_key;
      if (ranked_above == CountW'(p) && place_watched[p]) watched_at_rank = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      full_q <= 1'b0;
      lead <= '0;
      keys_seen <= '0;
      empty_report <= 1'b0;
      watching <= 1'b0;
      report_now <= 1'b0;
      late_pending <= 1'b0;
    end else begin
      full_q <= m_full;
      lead <= lead_next;
      keys_seen <= (s_complete ? '0 : keys_seen) | arriving_keys;
      empty_report <= s_close && lead_complete < 0;
      report_now <= closing;
      late_pending <= in_event && late_now;

      if (start) watching <= 1'b1;
      else if (settled) watching <= 1'b0;

      if (active) begin
        closed <= was_closed || closing;
        completed <= !start && (completed || completing);
        if (start) reported <= lead_complete < 0;
        else if (report_now) reported <= 1'b1;
        if (closing) forced <= !completing && !(completed && !start);
        if (s_close && !was_closed) closes_before <= remaining - 1'b1;
        else closes_before <= remaining;
      end

      if (start) begin
        late_out <= '0;
        kept_and_dropped <= '0;
      end

      if (in_event) begin
        watch_seen <= (watch_seen && !start) || (!late_now && arrival_watched);
        entered <= (start ? '0 : entered) + (late_now ? '0 : arrivals);
        ranked_above <= (start ? '0 : ranked_above) + (late_now ? '0 : arrivals_above);
        late_in <= (start ? '0 : late_in) + (late_now ? arrivals : '0);
      end
      if (watching && late_pending) late_out <= late_out + SumW'(m_late_drops);
      if (watching && report_now) kept_and_dropped <= SumW'(m_bank_cnt) + SumW'(m_drops);
    end
  end

  // Environment
  // Keys are unique within an event and the watched key has the watched pT.
  // A completion needs m_full low in the cycle before, as the concentrator
  // holds it. Closes run at most two events ahead of completions, because the
  // owed counter holds no more force-closed events.
  logic [ PtW-1:0] watch_pt_q;
  logic [KeyW-1:0] watch_key_q;

  always_ff @(posedge clk) begin
    watch_pt_q  <= watch_pt;
    watch_key_q <= watch_key;
  end

  // Overrun flag of the head bank, registered from the next value that the
  // store sends out
  logic m_overrun;

  always_ff @(posedge clk) m_overrun <= m_overrun_next;

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (watch_pt == watch_pt_q && watch_key == watch_key_q);
    if (s_complete) assume (!full_q);
    assume (lead_next >= -2);
    for (int j = 0; j < N_IN; j++)
    if (s_valid[j]) begin
      assume (s_complete || !keys_seen[s_key[j*KeyW+:KeyW]]);
      if (s_key[j*KeyW+:KeyW] == watch_key) assume (s_pt[j*PtW+:PtW] == watch_pt);
      for (int i = 0; i < j; i++)
      if (s_valid[i]) assume (s_key[i*KeyW+:KeyW] != s_key[j*KeyW+:KeyW]);
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n && RANKS) begin
      keep_ranked :
      assert (!(report_now && watch_seen && ranked_above < CAP) ||
              (SumW'(ranked_above) < SumW'(m_bank_cnt) && watched_at_rank));
      drop_lowest :
      assert (!(report_now && watch_seen && ranked_above >= CAP) ||
              (m_bank_cnt == CNT_W'(CAP) && &place_above));
    end
    if (started && rst_n && COUNTS) begin
      kept_count :
      assert (!report_now || (m_overrun == forced &&
              SumW'(m_bank_cnt) == (entered < CAP ? SumW'(entered) : SumW'(CAP))));
      empty_force_close :
      assert (!empty_report || (m_bank_cnt == '0 && m_drops == '0 && m_overrun));
      conserved :
      assert (!settled || kept_and_dropped + late_out == SumW'(entered) + SumW'(late_in));
    end
  end

endmodule
`default_nettype wire
