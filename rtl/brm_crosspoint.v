`include "brm_defs.vh"

// Crosspoint FIFO, shift register with the head always in entry 0
module brm_crosspoint #(
    parameter integer WIDTH = `BRM_ROBJ_W + 1,
    parameter integer DEPTH = `BRM_XP_DEPTH
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    output wire [WIDTH-1:0] m_data,
    input  wire             m_pop
);

  localparam integer COUNT_W = $clog2(DEPTH + 1);

  reg     [DEPTH*WIDTH-1:0] entry_reg;
  reg     [DEPTH*WIDTH-1:0] entry_next;
  reg     [    COUNT_W-1:0] count_reg;
  reg     [    COUNT_W-1:0] count_next;

  wire                      pop = m_pop && (count_reg != {COUNT_W{1'b0}});
  wire                      push = s_valid && (count_reg != DEPTH[COUNT_W-1:0]);
  wire    [    COUNT_W-1:0] write_index = count_reg - {{(COUNT_W - 1) {1'b0}}, pop};

  integer                   i;

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      entry_next[i*WIDTH+:WIDTH] = entry_reg[i*WIDTH+:WIDTH];
      if (pop && (i < DEPTH - 1)) entry_next[i*WIDTH+:WIDTH] = entry_reg[(i+1)*WIDTH+:WIDTH];
      if (push && (write_index == i[COUNT_W-1:0])) entry_next[i*WIDTH+:WIDTH] = s_data;
    end
    count_next = count_reg - {{(COUNT_W - 1) {1'b0}}, pop} + {{(COUNT_W - 1) {1'b0}}, push};
  end

  always @(posedge clk) begin
    if (!rst_n) count_reg <= {COUNT_W{1'b0}};
    else count_reg <= count_next;
  end

  always @(posedge clk) entry_reg <= entry_next;

  assign m_valid = count_reg != {COUNT_W{1'b0}};
  assign m_data  = entry_reg[WIDTH-1:0];

endmodule
