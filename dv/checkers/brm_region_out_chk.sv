`default_nettype none
// Watched objects through one region output, from crosspoint push to store input
`include "brm_defs.vh"

module brm_region_out_chk #(
    parameter int N_XP  = 12,
    parameter int N_SEL = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                N_XP-1:0] s_xp_push,
    input logic [N_XP*(`BRM_ROBJ_W+1)-1:0] s_xp_data,
    input logic [                N_XP-1:0] m_xp_pop,
    input logic [N_XP*(`BRM_ROBJ_W+1)-1:0] head_data,
    input logic [               N_SEL-1:0] bundle_valid,
    input logic [   N_SEL*`BRM_ROBJ_W-1:0] bundle_data,
    input logic                            bundle_complete
);

  localparam int W = `BRM_ROBJ_W;
  localparam int CountW = 4;

  // Each crosspoint watches one object at a time, the next one pushed after the
  // previous watch ended. We know it by its key, which is unique only within an
  // event, so bundles are compared only while its own event is current.
  for (genvar x = 0; x < N_XP; x++) begin : g_xp
    wire push_marker = s_xp_data[x*(W+1)+W];
    wire [W-1:0] push_object = s_xp_data[x*(W+1)+:W];
    wire head_marker = head_data[x*(W+1)+W];
    wire [W-1:0] head_object = head_data[x*(W+1)+:W];

    logic active_reg;
    logic [W-1:0] watched_reg;
    logic popped_reg;
    logic popped_now_reg;
    logic [CountW-1:0] held_reg;
    logic [CountW-1:0] ahead_reg;
    logic [CountW-1:0] open_events_reg;
    logic [CountW-1:0] events_ahead_reg;
    logic [1:0] seen_reg;
    logic [1:0] seen_now;

    wire push = s_xp_push[x];
    wire pop = m_xp_pop[x];
    wire start = !active_reg && push && !push_marker;
    wire own_event = events_ahead_reg == 0 || (events_ahead_reg == 1 && bundle_complete);
    wire finish = active_reg && bundle_complete && events_ahead_reg == 0;
    wire watched_pop = active_reg && !popped_reg && pop && ahead_reg == 0;

    always_comb begin
      seen_now = '0;
      for (int s = 0; s < N_SEL; s++)
      if (active_reg && own_event && !finish && bundle_valid[s] && bundle_data[s*W+:W] == watched_reg)
        seen_now += 2'd1;
    end

    // Entries held, markers not yet completed, and the same ahead of the watch
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active_reg      <= 1'b0;
        popped_reg      <= 1'b0;
        popped_now_reg  <= 1'b0;
        held_reg        <= '0;
        open_events_reg <= '0;
        seen_reg        <= '0;
      end else begin
        held_reg <= held_reg + CountW'(push) - CountW'(pop);
        popped_now_reg <= watched_pop;
        open_events_reg <= open_events_reg + CountW'(push && push_marker) -
            CountW'(bundle_complete);

        if (start) begin
          active_reg       <= 1'b1;
          watched_reg      <= push_object;
          popped_reg       <= 1'b0;
          ahead_reg        <= held_reg - CountW'(pop);
          events_ahead_reg <= open_events_reg - CountW'(bundle_complete);
          seen_reg         <= '0;
        end else if (finish) begin
          active_reg <= 1'b0;
        end else if (active_reg) begin
          if (bundle_complete) events_ahead_reg <= events_ahead_reg - 1'b1;
          if (watched_pop) popped_reg <= 1'b1;
          else if (pop && !popped_reg) ahead_reg <= ahead_reg - 1'b1;
          seen_reg <= seen_reg + seen_now;
        end
      end
    end

    a_watch_once :
    assert property (@(posedge clk) disable iff (!rst_n) (seen_now != 0) |-> (seen_reg == 0 && seen_now == 1))
    else $error("crosspoint %0d object %h reached the store twice", x, watched_reg);

    // The antecedent is registered, because a |=> attempt is not cancelled by
    // reset.
    a_watch_next_bundle :
    assert property (@(posedge clk) disable iff (!rst_n) popped_now_reg |-> (seen_now == 1))
    else $error("crosspoint %0d object %h popped but not in the next bundle", x, watched_reg);

    a_watch_delivered :
    assert property (@(posedge clk) disable iff (!rst_n) finish |-> (seen_reg == 1))
    else $error("crosspoint %0d object %h missing when its event completed", x, watched_reg);

    a_watch_order :
    assert property (@(posedge clk) disable iff (!rst_n) watched_pop |-> (!head_marker && head_object == watched_reg))
    else $error("crosspoint %0d popped %h where %h was due", x, head_object, watched_reg);
  end

endmodule

bind brm_region_out brm_region_out_chk #(
    .N_XP (N_XP),
    .N_SEL(N_SEL)
) u_region_out_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_xp_push      (s_xp_push),
    .s_xp_data      (s_xp_data),
    .m_xp_pop       (m_xp_pop),
    .head_data      (head_data),
    .bundle_valid   (bundle_valid),
    .bundle_data    (bundle_data),
    .bundle_complete(bundle_complete)
);
`default_nettype wire
