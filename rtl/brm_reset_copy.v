// Registered copy of the reset request for one unit
module brm_reset_copy (
    input  wire clk,
    input  wire s_rst_n,
    output wire m_rst_n
);

  // No reset on this flop. Every unit takes its copy from an instance of its
  // own, because Yosys merges flops with the same input inside one module.
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= s_rst_n;
  end

  assign m_rst_n = rst_n_reg;

endmodule
