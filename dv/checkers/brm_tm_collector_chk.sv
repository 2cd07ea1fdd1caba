`default_nettype none
`include "brm_defs.vh"

// Bound checker for brm_tm_collector
module brm_tm_collector_chk (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [`BRM_N_INST*`BRM_N_STREAMS-1:0] m_axis_cand_tvalid,
    input wire [                           3:0] subst_pending,
    input wire [                           3:0] order_pending,
    input wire                                  ev_order_error
);

  default clocking cb @(posedge clk);
  endclocking

  a_reset_quiet :
  assert property (!rst_n |=> m_axis_cand_tvalid == '0);

  a_subst_pending :
  assert property (disable iff (!rst_n) subst_pending != 4'hF);

  a_order_pending :
  assert property (disable iff (!rst_n) order_pending != 4'hF);

  // Cover points
  // The pending count only moves when two lanes err in one cycle, so we cover
  // the counted pulse itself
  c_collector_order_error :
  cover property (disable iff (!rst_n) ev_order_error);

endmodule

bind brm_tm_collector brm_tm_collector_chk u_tm_collector_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_cand_tvalid(m_axis_cand_tvalid),
    .subst_pending(u_subst_pulses.pending_reg),
    .order_pending(u_order_pulses.pending_reg),
    .ev_order_error(ev_order_error)
);
`default_nettype wire
