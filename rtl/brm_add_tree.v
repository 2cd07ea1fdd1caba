// Pipelined sum of N unsigned inputs. Each level adds groups of four values
// and registers them, and a short group at the end of a level is filled with
// zeros, so the sum of the inputs of one cycle leaves LATENCY cycles later.
// A level is two bits wider than the one below it.
module brm_add_tree #(
    parameter N     = 144,
    parameter IN_W  = 20,
    parameter OUT_W = 28
) (
    input  wire              clk,
    input  wire [N*IN_W-1:0] s_data,
    output wire [ OUT_W-1:0] m_sum
);

  `include "brm_add_tree.vh"

  localparam GROUP = 4;
  localparam GROWTH = 2;
  localparam LEVELS = brm_add_tree_levels(N);
  localparam LATENCY = LEVELS;
  localparam TOP_W = IN_W + GROWTH * LEVELS;

  // Values at a level, the inputs being level 0
  function integer level_count;
    input integer depth;
    integer i;
    begin
      level_count = N;
      for (i = 0; i < depth; i = i + 1) begin
        level_count = (level_count + GROUP - 1) / GROUP;
      end
    end
  endfunction

  // Bits of N times the largest input
  function integer sum_bits;
    input integer count;
    input integer width;
    reg [63:0] largest;
    begin
      largest  = $unsigned(count) * ((64'd1 << width) - 64'd1);
      sum_bits = 0;
      while (largest != 0) begin
        largest  = largest >> 1;
        sum_bits = sum_bits + 1;
      end
    end
  endfunction

  // Verilog-2005 has no $error, so a bad parameter set instantiates a module that does not exist
  generate
    if (N < 2 || IN_W < 1 || OUT_W < sum_bits(N, IN_W)) begin : g_bad_parameters
      brm_add_tree_bad_parameters u_bad_parameters ();
    end
  endgenerate

  genvar level, node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam TERMS = level_count(level - 1);
      localparam NODES = level_count(level);
      localparam TERM_W = IN_W + GROWTH * (level - 1);
      localparam SUM_W = TERM_W + GROWTH;

      wire [TERMS*TERM_W-1:0] terms;
      wire [NODES*GROUP*TERM_W-1:0] group_terms;
      reg [NODES*SUM_W-1:0] sum_reg;

      if (level == 1) begin : g_inputs
        assign terms = s_data;
      end else begin : g_below
        assign terms = g_level[level-1].sum_reg;
      end

      // Zeros after the last term
      if (NODES * GROUP > TERMS) begin : g_pad
        assign group_terms = {{((NODES * GROUP - TERMS) * TERM_W) {1'b0}}, terms};
      end else begin : g_full
        assign group_terms = terms;
      end

      // Each pair sum is exactly one bit wider than its terms. Yosys merges
      // the three adds of a group into one carry-save adder only when the
      // widths already match, because after flattening its width pass does
      // not trim a wider pair sum before the merge.
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [GROUP*TERM_W-1:0] group = group_terms[node*GROUP*TERM_W+:GROUP*TERM_W];
        wire [TERM_W:0] low = {1'b0, group[0+:TERM_W]} + {1'b0, group[TERM_W+:TERM_W]};
        wire [TERM_W:0] high = {1'b0, group[2*TERM_W+:TERM_W]} + {1'b0, group[3*TERM_W+:TERM_W]};

        always @(posedge clk) begin
          sum_reg[node*SUM_W+:SUM_W] <= {1'b0, low} + {1'b0, high};
        end
      end
    end
  endgenerate

  // Output at OUT_W, which the check above keeps wide enough for the sum
  wire [TOP_W-1:0] top = g_level[LATENCY].sum_reg;

  generate
    if (OUT_W > TOP_W) begin : g_widen
      assign m_sum = {{(OUT_W - TOP_W) {1'b0}}, top};
    end else begin : g_fit
      assign m_sum = top[OUT_W-1:0];
    end
  endgenerate

endmodule
