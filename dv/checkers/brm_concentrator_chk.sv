// Concentrator selection rules
module brm_concentrator_chk #(
    parameter int N_XP  = 12,
    parameter int N_SEL = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic [N_XP-1:0] s_head_valid,
    input logic [N_XP-1:0] m_pop,
    input logic [N_XP-1:0] pick,
    input logic [N_XP-1:0] done_reg,
    input logic            complete
);

  pop_only_valid_heads :
  assert property (@(posedge clk) disable iff (!rst_n) (m_pop & ~s_head_valid) == '0);

  at_most_n_sel :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(pick) <= N_SEL);

  // outside the completion cycle only unfinished crosspoints are served
  parked_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !complete |-> ((pick & done_reg) == '0));

  // Cover points
  c_concentrator_all_outputs :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(pick) == N_SEL);

  c_concentrator_contention :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(s_head_valid & ~done_reg) > N_SEL);

endmodule

bind brm_concentrator brm_concentrator_chk #(
    .N_XP (N_XP),
    .N_SEL(N_SEL)
) u_concentrator_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_head_valid(s_head_valid),
    .m_pop       (m_pop),
    .pick        (pick),
    .done_reg    (done_reg),
    .complete    (complete)
);
