`default_nettype none
// Concentrator selection rules
`include "brm_defs.vh"

module brm_concentrator_chk #(
    parameter int N_XP  = 12,
    parameter int N_SEL = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                N_XP-1:0] s_head_valid,
    input logic [N_XP*(`BRM_ROBJ_W+1)-1:0] s_head_data,
    input logic                            s_full,
    input logic [                N_XP-1:0] m_pop,
    input logic                            m_complete,
    input logic [                N_XP-1:0] pick,
    input logic [                N_XP-1:0] done_reg,
    input logic                            complete
);

  localparam int WAIT_LIMIT = (N_XP - 1) / N_SEL;
  localparam int XP_W = `BRM_ROBJ_W + 1;

  // Event bookkeeping from the ports
  logic        [N_XP-1:0] head_marker;
  logic        [N_XP-1:0] parked_q;
  logic                   complete_q;
  int unsigned            wait_q      [N_XP];

  always_comb for (int x = 0; x < N_XP; x++) head_marker[x] = s_head_data[x*XP_W+XP_W-1];

  wire [N_XP-1:0] current = s_head_valid & ~parked_q;
  wire [N_XP-1:0] marker_popped = m_pop & current & head_marker;
  wire seen_complete = &(parked_q | marker_popped) && !s_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_q   <= '0;
      complete_q <= 1'b0;
    end else begin
      parked_q   <= seen_complete ? '0 : (parked_q | marker_popped);
      complete_q <= seen_complete;
    end
    for (int x = 0; x < N_XP; x++)
    if (!rst_n || !current[x] || head_marker[x] || m_pop[x]) wait_q[x] <= 0;
    else wait_q[x] <= wait_q[x] + 1;
  end

  pop_only_valid_heads :
  assert property (@(posedge clk) disable iff (!rst_n) (m_pop & ~s_head_valid) == '0);

  at_most_n_sel :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(pick) <= N_SEL);

  select_width :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      m_pop & s_head_valid & ~head_marker
  ) <= N_SEL);

  completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_complete == complete_q && ((m_pop & parked_q) == '0 || seen_complete));

  // A current marker pops at once, a current object within WAIT_LIMIT waits
  for (genvar x = 0; x < N_XP; x++) begin : g_progress
    progress_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        current[x] && (head_marker[x] || wait_q[x] >= WAIT_LIMIT) |-> m_pop[x])
    else $error("crosspoint %0d head not served after %0d cycles", x, wait_q[x]);
  end

  // Outside the completion cycle only unfinished crosspoints are served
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
    .s_head_data (s_head_data),
    .s_full      (s_full),
    .m_pop       (m_pop),
    .m_complete  (m_complete),
    .pick        (pick),
    .done_reg    (done_reg),
    .complete    (complete)
);
`default_nettype wire
