`default_nettype none
// Crosspoint FIFO bounds
module brm_crosspoint_chk #(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               m_pop,
    input logic [COUNT_W-1:0] count_reg
);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> (count_reg < DEPTH))
  else $error("crosspoint write while full");

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_pop |-> (count_reg != 0))
  else $error("crosspoint pop while empty");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= DEPTH);

  // Cover points
  c_crosspoint_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_reg == COUNT_W'(DEPTH));

  c_crosspoint_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) s_valid && m_pop && count_reg != 0);

endmodule

bind brm_crosspoint brm_crosspoint_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_crosspoint_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (s_valid),
    .m_pop    (m_pop),
    .count_reg(count_reg)
);
`default_nettype wire
