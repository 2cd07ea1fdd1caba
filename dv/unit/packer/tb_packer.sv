`default_nettype none
`include "brm_defs.vh"

// Output packer against a ring model, with missing and stale regions
module tb_packer;

  localparam int N_OUT = `BRM_N_OUT_CAND;
  localparam int WCAND_W = `BRM_WCAND_W;
  localparam int N_SLOTS = 3;
  localparam int RING = `BRM_OUT_RING;
  localparam int BEATS = `BRM_OUT_BEATS;
  localparam int EVENT_PERIOD = `BRM_EVENT_PERIOD;
  localparam int SLOT_PERIOD = `BRM_SLOT_PERIOD;
  localparam int RandomEvents = 400;
  localparam int Seed = 7_717;
  localparam int WatchdogCycles = 200_000;

  // Writes at 0, 20 and 40 cycles into an event, output start at 58, as in
  // the instance schedule (packer write at 189, first beat at 248).
  localparam int OutOffset = `BRM_T_OUT_FIRST - 1 - `BRM_T_PACK;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     in_start = 1'b0;
  logic [              5:0] in_tok = '0;
  logic [N_OUT*WCAND_W-1:0] s_rank = '0;
  logic [        N_OUT-1:0] s_rank_valid = '0;
  logic                     out_start = 1'b0;
  logic [   `BRM_CTX_W-1:0] out_ctx = '0;
  logic [    `BRM_ID_W-1:0] out_id = '0;
  logic [ `BRM_FLAGS_W-1:0] out_flags = '0;
  logic [  `BRM_DATA_W-1:0] tdata;
  logic                     tvalid;
  logic                     tlast;
  logic [ `BRM_TUSER_W-1:0] tuser;

  brm_packer u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_start     (in_start),
      .in_tok       (in_tok),
      .s_rank       (s_rank),
      .s_rank_valid (s_rank_valid),
      .out_start    (out_start),
      .out_ctx      (out_ctx),
      .out_id       (out_id),
      .out_flags    (out_flags),
      .m_axis_tdata (tdata),
      .m_axis_tvalid(tvalid),
      .m_axis_tlast (tlast),
      .m_axis_tuser (tuser)
  );

  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Ring model: the last four regions written, the newest one per slot, and
  // a read mark. A slot is sent when its newest region carries the event's
  // epoch parity and context and has not been read yet.
  logic [5:0] ring_tok[RING];
  logic [63:0] ring_word[RING][N_OUT];
  bit ring_valid[RING];
  int write_ptr;
  int last_entry[N_SLOTS];

  function automatic logic [63:0] candidate_word(logic [WCAND_W-1:0] wcand, logic valid);
    logic [63:0] word = '0;
    int cand_type = int'(wcand[`BRM_CAND_TYPE]);
    if (!valid) return '0;
    word[19:0] = wcand[`BRM_WCAND_WPT];
    word[30:20] = wcand[`BRM_CAND_ETA];
    word[41:31] = wcand[`BRM_CAND_PHI];
    word[44:42] = wcand[`BRM_CAND_TYPE];
    word[45] = wcand[`BRM_CAND_CHARGE];
    word[55:46] = (cand_type >= 1 && cand_type <= 3) ? wcand[`BRM_CAND_Z0] : wcand[`BRM_WCAND_WEIGHT];
    return word;
  endfunction

  function automatic void model_reset();
    write_ptr = 0;
    foreach (ring_valid[e]) ring_valid[e] = 1'b0;
    foreach (last_entry[j]) last_entry[j] = 0;
  endfunction

  function automatic void model_write(logic [5:0] tok, logic [N_OUT*WCAND_W-1:0] rank,
                                      logic [N_OUT-1:0] valid);
    ring_tok[write_ptr] = tok;
    for (int w = 0; w < N_OUT; w++)
    ring_word[write_ptr][w] = candidate_word(rank[WCAND_W*w+:WCAND_W], valid[w]);
    ring_valid[write_ptr] = 1'b1;
    last_entry[tok[1:0]] = write_ptr;
    write_ptr = (write_ptr + 1) % RING;
  endfunction

  // Expected beats of the event in flight
  logic [63:0] expected_word [$];
  logic [47:0] expected_user;
  int          sent_slots;
  int          null_slots;

  function automatic void model_out(logic epoch, logic [2:0] ctx, logic [31:0] id,
                                    logic [15:0] flags);
    bit fresh[N_SLOTS];
    for (int j = 0; j < N_SLOTS; j++) begin
      int e = last_entry[j];
      fresh[j] = ring_valid[e] && ring_tok[e] == {epoch, ctx, 2'(j)};
      for (int w = 0; w < N_OUT; w++)
      expected_word.push_back((fresh[j] && !flags[`BRM_FLAG_ERROR]) ? ring_word[e][w] : 64'd0);
      if (fresh[j] && !flags[`BRM_FLAG_ERROR]) sent_slots++;
      else null_slots++;
    end
    for (int j = 0; j < N_SLOTS; j++) if (fresh[j]) ring_valid[last_entry[j]] = 1'b0;
    expected_user = {flags, id};
  endfunction

  // The driver changes rst_n at the same falling edge as this check, so the
  // check goes by the reset that the packer saw at the last rising edge.
  logic rst_n_sampled = 1'b0;
  always @(posedge clk) rst_n_sampled <= rst_n;

  // Output check
  int beats_checked = 0;
  always @(negedge clk) begin
    if (!rst_n_sampled) begin
      if (tvalid !== 1'b0) $fatal(1, "TVALID %b in reset at cycle %0d", tvalid, cycle);
    end else if (tvalid) begin
      logic [63:0] want;
      if (expected_word.size() == 0) $fatal(1, "beat with no event in flight at cycle %0d", cycle);
      want = expected_word.pop_front();
      if (tdata !== want || tuser !== expected_user || tlast !== (expected_word.size() == 0))
        $fatal(
            1,
            "cycle %0d beat %0d: expected %h/%h/%b, got %h/%h/%b",
            cycle,
            BEATS - 1 - expected_word.size(),
            want,
            expected_user,
            expected_word.size() == 0,
            tdata,
            tuser,
            tlast
        );
      beats_checked++;
    end else if (expected_word.size() > 0 && expected_word.size() < BEATS) begin
      $fatal(1, "TVALID low with %0d beats due at cycle %0d", expected_word.size(), cycle);
    end
  end

  // Driver. Values set at a negedge belong to the next cycle.
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_start  = 1'b0;
      out_start = 1'b0;
      in_tok    = 6'($urandom);
      for (int i = 0; i < N_OUT * WCAND_W; i += 32) s_rank[i+:32] = $urandom;
      s_rank_valid = N_OUT'($urandom);
    end
  endtask

  task automatic write_region(logic epoch, logic [2:0] ctx, int slot);
    int count = $urandom_range(0, N_OUT);
    @(negedge clk);
    out_start = 1'b0;
    in_start  = 1'b1;
    in_tok    = {epoch, ctx, 2'(slot)};
    for (int i = 0; i < N_OUT * WCAND_W; i += 32) s_rank[i+:32] = $urandom;
    for (int r = 0; r < N_OUT; r++) begin
      s_rank[WCAND_W*r+1+:3] = 3'($urandom_range(1, 5));
      s_rank_valid[r] = r < count;
    end
    model_write(in_tok, s_rank, s_rank_valid);
  endtask

  // Sets the output start for the coming cycle, at the current negedge
  function automatic void set_output(logic epoch, logic [2:0] ctx, logic [31:0] id, logic error);
    logic [15:0] flags = '0;
    flags[`BRM_FLAG_EPOCH] = epoch;
    flags[`BRM_FLAG_ERROR] = error;
    flags[`BRM_FLAG_CRC]   = error;
    in_start  = 1'b0;
    out_start = 1'b1;
    out_ctx   = ctx;
    out_id    = id;
    out_flags = flags;
    model_out(epoch, ctx, id, flags);
  endfunction

  task automatic start_output(logic epoch, logic [2:0] ctx, logic [31:0] id, logic error);
    @(negedge clk);
    set_output(epoch, ctx, id, error);
  endtask

  // One event: up to three regions written at 0, 20 and 40, then the output
  // start at 58. A missing slot is simply not written.
  task automatic run_event(logic epoch, logic [2:0] ctx, logic [31:0] id, bit missing[N_SLOTS],
                           logic error);
    for (int j = 0; j < N_SLOTS; j++) begin
      if (missing[j]) idle(1);
      else write_region(epoch, ctx, j);
      idle((j < N_SLOTS - 1) ? SLOT_PERIOD - 1 : OutOffset - (N_SLOTS - 1) * SLOT_PERIOD - 1);
    end
    start_output(epoch, ctx, id, error);
    idle(EVENT_PERIOD - OutOffset - 1);
  endtask

  // The outputs of the cycle in which rst_n falls are still checked against
  // the model, so the model is cleared one cycle later.
  task automatic assert_reset();
    rst_n     = 1'b0;
    in_start  = 1'b0;
    out_start = 1'b0;
    @(negedge clk);
    expected_word.delete();
    model_reset();
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    assert_reset();
    repeat (cycles - 2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain();
    while (expected_word.size() > 0) @(negedge clk);
    idle(4);
  endtask

  // A region of an event that never sent its output is still in the ring when
  // a later event of the same epoch parity misses that slot.
  int stale_checks = 0;
  task automatic stale_region(logic epoch, logic [2:0] stale_ctx, logic [2:0] ctx, int slot);
    bit missing[N_SLOTS];
    int nulls_before;
    apply_reset(3);
    idle(SLOT_PERIOD * slot);
    write_region(epoch, stale_ctx, slot);
    idle(EVENT_PERIOD - SLOT_PERIOD * slot - 1);
    foreach (missing[j]) missing[j] = j == slot;
    nulls_before = null_slots;
    run_event(epoch, ctx, 32'h5000 + 32'(ctx), missing, 1'b0);
    if (null_slots != nulls_before + 1)
      $fatal(1, "model: stale slot %0d not expected as null words", slot);
    drain();
    stale_checks++;
  endtask

  int events = 0;
  int missing_regions = 0;
  int flagged_events = 0;
  int resets = 0;

  initial begin
    bit missing[N_SLOTS];
    logic epoch = 1'b0;
    logic [2:0] ctx = '0;

    void'($urandom(Seed));
    model_reset();
    idle(4);
    rst_n = 1'b1;
    idle(3);

    // Directed: every slot present, then slot 1 missing
    foreach (missing[j]) missing[j] = 1'b0;
    run_event(1'b0, 3'd0, 32'h100, missing, 1'b0);
    missing[1] = 1'b1;
    run_event(1'b0, 3'd1, 32'h106, missing, 1'b0);
    drain();

    // Stale regions of the same parity in each slot, and across contexts
    // that differ in one bit
    stale_region(1'b0, 3'd2, 3'd3, 1);
    stale_region(1'b1, 3'd5, 3'd6, 2);
    stale_region(1'b0, 3'd7, 3'd0, 0);
    stale_region(1'b1, 3'd4, 3'd0, 1);

    // Reset during the beats, then an output on the first cycle after the
    // reset, which finds the ring empty
    foreach (missing[j]) missing[j] = 1'b0;
    run_event(1'b1, 3'd2, 32'h200, missing, 1'b0);
    idle(10);
    @(negedge clk);
    assert_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    set_output(1'b1, 3'd2, 32'h200, 1'b0);
    idle(EVENT_PERIOD);
    drain();
    resets++;

    // Random events with missing regions, flagged events and epoch changes
    for (int e = 0; e < RandomEvents; e++) begin
      bit error;
      if ($urandom_range(0, 9) == 0) epoch = ~epoch;
      foreach (missing[j]) begin
        missing[j] = $urandom_range(0, 6) == 0;
        missing_regions += missing[j];
      end
      error = $urandom_range(0, 7) == 0;
      flagged_events += error;
      run_event(epoch, ctx, 32'h1000 + 32'(6 * e), missing, error);
      ctx = ctx + 1'b1;
      events++;
      if (e == RandomEvents / 2) begin
        drain();
        apply_reset(4);
        resets++;
      end
    end
    drain();

    if (stale_checks != 4) $fatal(1, "only %0d stale-region cases ran", stale_checks);
    $display(
        "TEST PASSED %0d random events, %0d missing regions, %0d flagged, %0d stale-region cases, %0d resets, %0d slots sent, %0d null slots, %0d beats",
        events, missing_regions, flagged_events, stale_checks, resets, sent_slots, null_slots,
        beats_checked);
    $finish;
  end

endmodule
`default_nettype wire
