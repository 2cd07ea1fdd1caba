`include "brm_defs.vh"

// Single-port RAM with a registered read. The 64 x 256 shape maps onto the
// fakeram7_64x256 macro of the platform, every other shape is a flop array.
module brm_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam MACRO_DEPTH = 64;
  localparam MACRO_WIDTH = 256;

  generate
    if ((DEPTH == MACRO_DEPTH) && (WIDTH == MACRO_WIDTH)) begin : g_macro
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_array
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce && we) begin
          mem_reg[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (ce && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
