`default_nettype none
// Bound checker for brm_regionizer
module brm_regionizer_chk #(
    parameter int N_REGIONS = 18
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [N_REGIONS-1:0] rpt_overrun
);

  // The report flop registers the OR of the next values of the store flags,
  // so it must equal the OR of the three flags in every cycle. The flags are
  // reached from the regionizer by name, because no port carries them.
  for (genvar r = 0; r < N_REGIONS; r++) begin : g_overrun
    wire [2:0] flags = {
      brm_regionizer.g_region[r].u_mu.u_store.bank0_overrun_reg,
      brm_regionizer.g_region[r].u_clu.u_store.bank0_overrun_reg,
      brm_regionizer.g_region[r].u_trk.u_store.bank0_overrun_reg
    };

    a_overrun_is_store_or :
    assert property (@(posedge clk) disable iff (!rst_n) rpt_overrun[r] == |flags)
    else $error("region %0d: rpt_overrun %b, store flags %b", r, rpt_overrun[r], flags);
  end

endmodule

bind brm_regionizer brm_regionizer_chk #(
    .N_REGIONS(N_REGIONS)
) u_regionizer_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .rpt_overrun(rpt_overrun)
);
`default_nettype wire
