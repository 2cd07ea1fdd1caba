// Registered copy of schedule strobes and their fields for one unit
module brm_strobe_copy #(
    parameter integer WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] s_data,
    output wire [WIDTH-1:0] m_data
);

  reg [WIDTH-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_reg <= {WIDTH{1'b0}};
    end else begin
      data_reg <= s_data;
    end
  end

  assign m_data = data_reg;

endmodule
