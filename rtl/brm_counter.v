`include "brm_defs.vh"

// 32-bit event counter that sticks at all ones
module brm_counter #(
    parameter ADD_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire [ADD_W-1:0] add,
    output wire [     31:0] count
);

  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  reg  [31:0] count_reg;
  wire [32:0] sum;

  assign sum = {1'b0, count_reg} + {{(33 - ADD_W) {1'b0}}, add};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg <= 32'd0;
    end else if (sum[32]) begin
      count_reg <= COUNT_MAX;
    end else begin
      count_reg <= sum[31:0];
    end
  end

  assign count = count_reg;

endmodule
