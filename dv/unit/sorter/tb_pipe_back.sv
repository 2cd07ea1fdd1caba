`default_nettype none
`include "brm_defs.vh"

// Weight stage, sorter and packer on the fixed event schedule, run after
// the unit cases of tb_sorter
module tb_pipe_back (
    input  logic start,
    output logic done
);

  localparam int N_CAND = `BRM_N_CAND;
  localparam int N_OUT = `BRM_N_OUT_CAND;
  localparam int CAND_W = `BRM_CAND_W;
  localparam int WCAND_W = `BRM_WCAND_W;
  localparam int N_SLOTS = 3;
  localparam int PERIOD = `BRM_EVENT_PERIOD;
  localparam int SLOT_PERIOD = `BRM_SLOT_PERIOD;
  localparam int T_WEIGHT = `BRM_T_WEIGHT;
  localparam int L_WEIGHT = `BRM_L_WEIGHT;
  localparam int T_OUT_START = `BRM_T_OUT_FIRST - 1;
  localparam int BEATS = `BRM_OUT_BEATS;
  localparam int N_EVENTS_A = 30;
  localparam int N_EVENTS_B = 170;
  localparam int N_EVENTS = N_EVENTS_A + N_EVENTS_B;
  localparam int N_REGIONS = N_EVENTS * N_SLOTS;
  localparam int BASE_A = 20;
  localparam int RESET_LEN = 12;
  localparam int WATCHDOG = 40000;
  localparam int MISSING_EVENT = 5;
  localparam int MISSING_SLOT = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 if (start && !done) clk = ~clk;

  // Stage connections
  logic                      weight_start;
  logic [               5:0] weight_tok;
  logic [ N_CAND*CAND_W-1:0] weight_cand;
  logic                      sort_start;
  logic [               5:0] sort_tok;
  logic [N_CAND*WCAND_W-1:0] sort_wcand;
  logic                      pack_start;
  logic [               5:0] pack_tok;
  logic [ N_OUT*WCAND_W-1:0] pack_rank;
  logic [         N_OUT-1:0] pack_rank_valid;
  logic                      out_start;
  logic [    `BRM_CTX_W-1:0] out_ctx;
  logic [     `BRM_ID_W-1:0] out_id;
  logic [  `BRM_FLAGS_W-1:0] out_flags;
  logic [   `BRM_DATA_W-1:0] tdata;
  logic                      tvalid;
  logic                      tlast;
  logic [  `BRM_TUSER_W-1:0] tuser;

  // Every weight table entry is 1.0, so each valid neutral gets weight 1.0
  // whatever its neighbours, and every track is primary.
  logic [    `BRM_CFG_W-1:0] cfg_flat;

  always_comb begin
    cfg_flat = '0;
    for (int t = 0; t < `BRM_N_BANDS * `BRM_PU_WT_N; t++)
    cfg_flat[`BRM_CFG_WT_LSB+`BRM_PU_WT_W*t+:`BRM_PU_WT_W] = `BRM_PU_WT_ONE;
  end

  brm_pu_weight u_weight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_start (weight_start),
      .in_tok   (weight_tok),
      .s_cand   (weight_cand),
      .cfg_bank0(cfg_flat),
      .cfg_bank1(cfg_flat),
      .out_start(sort_start),
      .out_tok  (sort_tok),
      .m_wcand  (sort_wcand)
  );

  brm_sorter u_sorter (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_start    (sort_start),
      .in_tok      (sort_tok),
      .s_wcand     (sort_wcand),
      .out_start   (pack_start),
      .out_tok     (pack_tok),
      .m_rank      (pack_rank),
      .m_rank_valid(pack_rank_valid)
  );

  brm_packer u_packer (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_start     (pack_start),
      .in_tok       (pack_tok),
      .s_rank       (pack_rank),
      .s_rank_valid (pack_rank_valid),
      .out_start    (out_start),
      .out_ctx      (out_ctx),
      .out_id       (out_id),
      .out_flags    (out_flags),
      .m_axis_tdata (tdata),
      .m_axis_tvalid(tvalid),
      .m_axis_tlast (tlast),
      .m_axis_tuser (tuser)
  );

  // Stimulus store
  logic [CAND_W-1:0] cand_store [N_REGIONS] [N_CAND];
  int                case_of    [N_REGIONS];
  int                event_t0   [ N_EVENTS];
  logic [      31:0] event_id   [ N_EVENTS];
  logic [      15:0] event_flags[ N_EVENTS];
  logic [      63:0] expected   [ N_EVENTS] [ BEATS];
  int                reset_at;
  int                reset_end;

  function automatic logic [CAND_W-1:0] make_cand(logic valid, logic core, logic [13:0] pt,
                                                  int index);
    logic [CAND_W-1:0] cand = '0;
    logic [2:0] cand_type;
    if (index < 24) cand_type = 3'($urandom_range(1, 3));
    else cand_type = 3'($urandom_range(4, 5));
    cand[`BRM_CAND_VALID] = valid;
    cand[`BRM_CAND_TYPE] = cand_type;
    cand[`BRM_CAND_PT] = pt;
    cand[`BRM_CAND_ETA] = 11'($urandom);
    cand[`BRM_CAND_PHI] = 11'($urandom);
    cand[`BRM_CAND_LPHI] = 10'($urandom);
    cand[`BRM_CAND_CHARGE] = (index < 24) ? 1'($urandom) : 1'b0;
    cand[`BRM_CAND_Z0] = 10'($urandom);
    cand[`BRM_CAND_CORE] = core;
    cand[`BRM_CAND_PRIMARY] = 1'b1;
    return cand;
  endfunction

  task automatic make_region(int region);
    int kind = region % 10;
    int picked[$];
    case_of[region] = kind;
    for (int i = 0; i < N_CAND; i++)
      cand_store[region][i] = make_cand(1'b0, 1'b0, 14'($urandom), i);
    case (kind)
      // Nothing valid
      0: ;
      // Few core candidates
      1, 2, 3: begin
        int n = (kind == 1) ? 5 : (kind == 2) ? 16 : 17;
        for (int i = 0; i < N_CAND; i++) picked.push_back(i);
        picked.shuffle();
        for (int k = 0; k < N_CAND; k++) begin
          int i = picked[k];
          cand_store[region][i] = make_cand(1'b1, k < n, 14'($urandom_range(1, 16383)), i);
        end
      end
      // Full region
      4:
      for (int i = 0; i < N_CAND; i++)
        cand_store[region][i] = make_cand(1'b1, 1'b1, 14'($urandom_range(1, 16383)), i);
      // All equal weighted pT
      5: for (int i = 0; i < N_CAND; i++) cand_store[region][i] = make_cand(1'b1, 1'b1, 14'd100, i);
      // Hard halo, soft core
      6:
      for (int i = 0; i < N_CAND; i++) begin
        logic core = (i % 4) == 1;
        cand_store[region][i] = make_cand(
            1'b1, core, core ? 14'($urandom_range(1, 50)) : 14'($urandom_range(10000, 16383)), i);
      end
      // Zero pT and invalid core candidates
      7:
      for (int i = 0; i < N_CAND; i++) begin
        case (i % 3)
          0: cand_store[region][i] = make_cand(1'b1, 1'b1, 14'd0, i);
          1: cand_store[region][i] = make_cand(1'b0, 1'b1, 14'($urandom_range(1, 16383)), i);
          default: cand_store[region][i] = make_cand(1'b1, 1'b1, 14'($urandom_range(1, 16383)), i);
        endcase
      end
      // Saturated pT
      8:
      for (int i = 0; i < N_CAND; i++)
        cand_store[region][i] = make_cand(1'b1, 1'b1, (i % 2 == 0) ? 14'h3fff : 14'($urandom), i);
      // Random with many ties
      default:
      for (int i = 0; i < N_CAND; i++)
        cand_store[region][i] = make_cand($urandom_range(0, 9) < 7, $urandom_range(0, 9) < 6,
                                          14'($urandom_range(0, 7)), i);
    endcase
  endtask

  // Model
  function automatic logic [19:0] model_wpt(logic [CAND_W-1:0] cand);
    int unsigned weight = cand[`BRM_CAND_VALID] ? 512 : 0;
    int unsigned wpt = (int'(cand[`BRM_CAND_PT]) * weight + 4) >> 3;
    return 20'(wpt);
  endfunction

  function automatic logic [9:0] model_weight(logic [CAND_W-1:0] cand);
    return cand[`BRM_CAND_VALID] ? 10'd512 : 10'd0;
  endfunction

  task automatic model_region(int region, int event_index, int slot, logic flagged, logic missing);
    int order[$];
    for (int i = 0; i < N_CAND; i++) begin
      logic [CAND_W-1:0] c = cand_store[region][i];
      if (c[`BRM_CAND_VALID] && c[`BRM_CAND_CORE] && model_wpt(c) != 0) order.push_back(i);
    end
    // Descending weighted pT, ties to the lower index
    for (int a = 1; a < order.size(); a++) begin
      int b = a;
      while (b > 0 && (model_wpt(
          cand_store[region][order[b]]
      ) > model_wpt(
          cand_store[region][order[b-1]]
      ))) begin
        int tmp = order[b];
        order[b]   = order[b-1];
        order[b-1] = tmp;
        b--;
      end
    end
    for (int r = 0; r < N_OUT; r++) begin
      logic [63:0] word = '0;
      if (r < order.size() && !flagged && !missing) begin
        logic [CAND_W-1:0] c = cand_store[region][order[r]];
        int t = int'(c[`BRM_CAND_TYPE]);
        word[19:0] = model_wpt(c);
        word[30:20] = c[`BRM_CAND_ETA];
        word[41:31] = c[`BRM_CAND_PHI];
        word[44:42] = c[`BRM_CAND_TYPE];
        word[45] = c[`BRM_CAND_CHARGE];
        word[55:46] = (t >= 1 && t <= 3) ? c[`BRM_CAND_Z0] : model_weight(c);
      end
      expected[event_index][N_OUT*slot+r] = word;
    end
  endtask

  // Schedule lookups
  function automatic int weight_region_at(int cycle, output int slot, output int event_index);
    for (int e = 0; e < N_EVENTS; e++) begin
      for (int j = 0; j < N_SLOTS; j++) begin
        int s = event_t0[e] + T_WEIGHT + SLOT_PERIOD * j;
        if (cycle >= s && cycle < s + SLOT_PERIOD && !(e == MISSING_EVENT && j == MISSING_SLOT)) begin
          slot = j;
          event_index = e;
          return cycle - s;
        end
      end
    end
    return -1;
  endfunction

  function automatic logic event_live(int e);
    // Events cut by the reset are not driven at all
    if (e < N_EVENTS_A) return event_t0[e] + T_OUT_START < reset_at;
    return 1'b1;
  endfunction

  int cycle = 0;
  int beats_checked = 0;
  int events_checked = 0;
  int regions_checked = 0;
  int weight_checked = 0;
  int current_event = -1;
  int current_beat = BEATS;
  logic null_event = 1'b0;
  logic [47:0] null_tuser;
  int reset_null_beats = 0;
  int case_hits[10];

  initial begin
    done = 1'b0;
    wait (start);
    process::self().srandom(32'd20261);
    for (int e = 0; e < N_EVENTS_A; e++) event_t0[e] = BASE_A + PERIOD * e;
    reset_at  = event_t0[N_EVENTS_A-1] + 200;
    reset_end = reset_at + RESET_LEN;

    // First weight start of the second run on the first cycle out of reset
    for (int e = N_EVENTS_A; e < N_EVENTS; e++)
    event_t0[e] = reset_end - T_WEIGHT + PERIOD * (e - N_EVENTS_A);
    for (int e = 0; e < N_EVENTS; e++) begin
      event_id[e] = 32'h1000 + 32'(6 * e);
      event_flags[e] = '0;
      event_flags[e][`BRM_FLAG_EPOCH] = (e / 4) % 2;
      if (e % 7 == 3) begin
        event_flags[e][`BRM_FLAG_ERROR] = 1'b1;
        event_flags[e][`BRM_FLAG_CRC]   = 1'b1;
      end
      event_flags[e][`BRM_FLAG_TRUNC] = (e % 5 == 1);
      for (int j = 0; j < N_SLOTS; j++) begin
        make_region(N_SLOTS * e + j);
        model_region(N_SLOTS * e + j, e, j, event_flags[e][`BRM_FLAG_ERROR],
                     e == MISSING_EVENT && j == MISSING_SLOT);
      end
    end
    null_tuser = {16'h0200, 32'hdead_beef};
  end

  // Check the outputs of this cycle, then set its inputs
  always @(negedge clk) begin
    int slot;
    int e;
    int offset;

    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: cycle %0d", cycle);

    // Output stream
    if (!rst_n && tvalid) $fatal(1, "TVALID high in reset at cycle %0d", cycle);
    if (tvalid) begin
      logic [63:0] expected_word;
      logic [47:0] expected_user;
      if (current_beat >= BEATS) $fatal(1, "beat outside an event at cycle %0d", cycle);
      expected_word = null_event ? 64'd0 : expected[current_event][current_beat];
      expected_user = null_event ? null_tuser : {event_flags[current_event], event_id[current_event]};
      if (tdata !== expected_word || tuser !== expected_user || tlast !== (current_beat == BEATS - 1))
        $fatal(
            1,
            "event %0d beat %0d cycle %0d region case %0d: expected %h/%h/%b, got %h/%h/%b",
            current_event,
            current_beat,
            cycle,
            null_event ? -1 : case_of[N_SLOTS*current_event+current_beat/N_OUT],
            expected_word,
            expected_user,
            current_beat == BEATS - 1,
            tdata,
            tuser,
            tlast
        );
      beats_checked++;
      if (null_event) reset_null_beats++;
      if (current_beat % N_OUT == N_OUT - 1 && !null_event) begin
        regions_checked++;
        case_hits[case_of[N_SLOTS*current_event+current_beat/N_OUT]]++;
      end
      if (current_beat == BEATS - 1 && !null_event) events_checked++;
      current_beat++;
    end else if (current_beat < BEATS && rst_n) begin
      $fatal(1, "TVALID low at beat %0d of event %0d, cycle %0d", current_beat, current_event,
             cycle);
    end

    // Weight stage output against the model
    if (sort_start) begin
      offset = weight_region_at(cycle - L_WEIGHT, slot, e);
      if (offset != 0)
        $fatal(1, "weight output at cycle %0d without a start %0d cycles before", cycle, L_WEIGHT);
      if (sort_tok !== {event_flags[e][`BRM_FLAG_EPOCH], 3'(e % 8), 2'(slot)})
        $fatal(1, "weight token %h at cycle %0d", sort_tok, cycle);
      for (int i = 0; i < N_CAND; i++) begin
        logic [ CAND_W-1:0] c;
        logic [WCAND_W-1:0] got;
        c   = cand_store[N_SLOTS*e+slot][i];
        got = sort_wcand[WCAND_W*i+:WCAND_W];
        if (got !== {model_wpt(c), model_weight(c), c})
          $fatal(
              1,
              "event %0d slot %0d cand %0d: weight stage expected %h, got %h",
              e,
              slot,
              i,
              {
                model_wpt(c), model_weight(c), c
              },
              got
          );
      end
      weight_checked++;
    end

    // Reset in mid-traffic
    if (cycle == 4) rst_n <= 1'b1;
    if (cycle == reset_at) rst_n <= 1'b0;
    if (cycle == reset_end) rst_n <= 1'b1;

    // Inputs
    weight_start <= 1'b0;
    out_start <= 1'b0;
    offset = weight_region_at(cycle, slot, e);
    if (cycle < 4 || (cycle >= reset_at && cycle < reset_end)) offset = -1;
    if (offset >= 0 && event_live(e)) begin
      weight_start <= offset == 0;
      weight_tok   <= {event_flags[e][`BRM_FLAG_EPOCH], 3'(e % 8), 2'(slot)};
      for (int i = 0; i < N_CAND; i++)
      weight_cand[CAND_W*i+:CAND_W] <= cand_store[N_SLOTS*e+slot][i];
    end else begin
      weight_tok <= 6'($urandom);

      // Filler goes through narrow variables, because Verilator 5.052 folds the
      // unrolled loop into one wide draw with one word fewer than the calls
      for (int i = 0; i < N_CAND; i++) begin
        logic [31:0] high;
        logic [31:0] low;
        high = $urandom;
        low  = $urandom;
        weight_cand[CAND_W*i+:CAND_W] <= CAND_W'({high, low});
      end
    end

    // An output window on the first cycle out of reset finds an empty ring.
    if (cycle == reset_end) begin
      out_start <= 1'b1;
      out_ctx <= 3'($urandom);
      out_id <= null_tuser[31:0];
      out_flags <= null_tuser[47:32];
      null_event <= 1'b1;
      current_beat <= 0;
    end
    for (int k = 0; k < N_EVENTS; k++) begin
      if (cycle == event_t0[k] + T_OUT_START && event_live(
              k
          ) && (k >= N_EVENTS_A || cycle < reset_at)) begin
        out_start <= 1'b1;
        out_ctx <= 3'(k % 8);
        out_id <= event_id[k];
        out_flags <= event_flags[k];
        current_event <= k;
        null_event <= 1'b0;
        current_beat <= 0;
      end
    end
    if (cycle == reset_at) current_beat <= BEATS;

    if (cycle > event_t0[N_EVENTS-1] + T_OUT_START + BEATS + 10) begin
      if (events_checked != N_EVENTS - 1 - 1 || reset_null_beats != BEATS)
        $fatal(1, "ended with %0d events and %0d null beats, expected %0d and %0d", events_checked,
               reset_null_beats, N_EVENTS - 2, BEATS);
      for (int k = 0; k < 10; k++)
      if (case_hits[k] == 0) $fatal(1, "region case %0d never checked", k);
      $display(
          "pipe back passed %0d events, %0d regions, %0d beats, %0d weight outputs, reset in traffic",
          events_checked, regions_checked, beats_checked, weight_checked);
      done = 1'b1;
    end
  end

endmodule
`default_nettype wire
