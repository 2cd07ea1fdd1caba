// Behavioural model of the ASAP7 fakeram7_64x256 macro
module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  reg [255:0] mem_reg[0:63];
  reg [255:0] rd_reg;

  // Read data holds through idle and write cycles
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
      end else begin
        rd_reg <= mem_reg[addr_in];
      end
    end
  end

  assign rd_out = rd_reg;

endmodule
