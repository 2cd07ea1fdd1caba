`default_nettype none
// Crosspoint credit checks, bound into every link dispatcher
module brm_credit_chk #(
    parameter int N_REGIONS = 18,
    parameter int XP_DEPTH  = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [N_REGIONS-1:0] m_xp_push,
    input logic [N_REGIONS-1:0] s_xp_pop
);

  localparam int CountW = $clog2(XP_DEPTH + 1) + 1;

  // Entries held per crosspoint, so the credit is XP_DEPTH minus this
  logic [CountW-1:0] held[N_REGIONS];

  always_ff @(posedge clk) begin
    for (int r = 0; r < N_REGIONS; r++)
    if (!rst_n) held[r] <= '0;
    else held[r] <= held[r] + CountW'(m_xp_push[r]) - CountW'(s_xp_pop[r]);
  end

  for (genvar r = 0; r < N_REGIONS; r++) begin : g_region
    a_credit_negative :
    assert property (@(posedge clk) disable iff (!rst_n) !(m_xp_push[r] && held[r] == XP_DEPTH))
    else $error("link pushes region %0d without a credit", r);

    a_credit_above_depth :
    assert property (@(posedge clk) disable iff (!rst_n) !(s_xp_pop[r] && held[r] == 0))
    else $error("credit returned for region %0d with its crosspoint empty", r);

    a_crosspoint_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) held[r] <= XP_DEPTH)
    else $error("crosspoint of region %0d holds %0d entries", r, held[r]);

    c_credit_exhausted :
    cover property (@(posedge clk) disable iff (!rst_n) held[r] == CountW'(XP_DEPTH));
  end

endmodule

bind brm_ingress brm_credit_chk #(
    .N_REGIONS(N_REGIONS),
    .XP_DEPTH (XP_DEPTH)
) u_credit_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .m_xp_push(m_xp_push),
    .s_xp_pop (s_xp_pop)
);
`default_nettype wire
