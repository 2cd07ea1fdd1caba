`default_nettype none
// Concentrator proof harness
`include "brm_defs.vh"

module brm_concentrator_formal #(
    parameter int N_XP  = 6,
    parameter int N_SEL = 4
) (
    input logic            clk,
    input logic            rst_n,
    input logic [N_XP-1:0] head_valid,
    input logic [N_XP-1:0] head_marker,
    input logic            s_full
);

  // A head object waits at most this many cycles before its pop
  localparam int WaitLimit = (N_XP - 1) / N_SEL;
  localparam int WaitW = $clog2(WaitLimit + 2);
  localparam int XpW = `BRM_ROBJ_W + 1;

  logic [    N_XP-1:0] m_pop;
  logic [   N_SEL-1:0] m_valid;
  logic                m_complete;
  logic [N_XP*XpW-1:0] head_data;

  always_comb
    for (int x = 0; x < N_XP; x++) head_data[x*XpW+:XpW] = {head_marker[x], {`BRM_ROBJ_W{1'b0}}};

  brm_concentrator #(
      .N_XP (N_XP),
      .N_SEL(N_SEL)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_head_valid(head_valid),
      .s_head_data (head_data),
      .m_pop       (m_pop),
      .s_full      (s_full),
      .m_valid     (m_valid),
      .m_data      (),
      .m_complete  (m_complete)
  );

  // Event bookkeeping from the ports
  logic started = 1'b0;
  logic [N_XP-1:0] parked;
  logic [N_XP-1:0] head_valid_q;
  logic [N_XP-1:0] head_marker_q;
  logic [N_XP-1:0] pop_q;
  logic complete_q;
  logic [N_XP*WaitW-1:0] wait_cycles;

  wire [N_XP-1:0] current = head_valid & ~parked;
  wire [N_XP-1:0] marker_pop = m_pop & current & head_marker;
  wire complete = &(parked | marker_pop) && !s_full;
  wire [N_XP-1:0] object_pop = m_pop & head_valid & ~head_marker;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    head_valid_q <= head_valid;
    head_marker_q <= head_marker;
    pop_q <= m_pop;
    if (!rst_n) begin
      parked <= '0;
      complete_q <= 1'b0;
    end else begin
      parked <= complete ? '0 : (parked | marker_pop);
      complete_q <= complete;
    end
    for (int x = 0; x < N_XP; x++)
    if (!rst_n || !current[x] || head_marker[x] || m_pop[x]) wait_cycles[x*WaitW+:WaitW] <= '0;
    else wait_cycles[x*WaitW+:WaitW] <= wait_cycles[x*WaitW+:WaitW] + 1'b1;
  end

  // Crosspoint heads hold until popped, and reset starts the trace
  always_comb begin
    if (!started) assume (!rst_n);
    for (int x = 0; x < N_XP; x++)
    if (started && rst_n && head_valid_q[x] && !pop_q[x]) begin
      assume (head_valid[x]);
      assume (head_marker[x] == head_marker_q[x]);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      no_empty_pop : assert ((m_pop & ~head_valid) == '0);
      select_width : assert ($countones(object_pop) <= N_SEL);
      completion : assert (m_complete == complete_q && ((m_pop & parked) == '0 || complete));
    end
  end

  // A current marker pops at once, a current object within the wait limit
  for (genvar x = 0; x < N_XP; x++) begin : g_progress
    always_comb
      if (started && rst_n)
        progress_bound :
        assert (!current[x] || m_pop[x] || (!head_marker[x] && wait_cycles[x*WaitW+:WaitW] < WaitLimit));
  end

endmodule
`default_nettype wire
