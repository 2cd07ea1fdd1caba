// Pipelined sum of N unsigned inputs. Each level adds groups of four values
// and registers them, and a short group at the end of a level is filled with
// zeros, so the sum of the inputs of one cycle leaves LATENCY cycles later.
// A level is two bits wider than the one below it, up to OUT_W.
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

  function integer level_width;
    input integer depth;
    begin
      if (depth == LEVELS || IN_W + GROWTH * depth > OUT_W) begin
        level_width = OUT_W;
      end else begin
        level_width = IN_W + GROWTH * depth;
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

  genvar level, term, node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam TERMS = level_count(level - 1);
      localparam NODES = level_count(level);
      localparam TERM_W = level_width(level - 1);
      localparam SUM_W = level_width(level);

      wire [TERMS*TERM_W-1:0] terms;
      wire [NODES*GROUP*SUM_W-1:0] group_terms;
      reg [NODES*SUM_W-1:0] sum_reg;

      if (level == 1) begin : g_inputs
        assign terms = s_data;
      end else begin : g_below
        assign terms = g_level[level-1].sum_reg;
      end

      // Terms at the level's width
      for (term = 0; term < NODES * GROUP; term = term + 1) begin : g_term
        if (term >= TERMS) begin : g_pad
          assign group_terms[term*SUM_W+:SUM_W] = {SUM_W{1'b0}};
        end else if (SUM_W > TERM_W) begin : g_widen
          assign group_terms[term*SUM_W+:SUM_W] = {
            {(SUM_W - TERM_W) {1'b0}}, terms[term*TERM_W+:TERM_W]
          };
        end else begin : g_same
          assign group_terms[term*SUM_W+:SUM_W] = terms[term*TERM_W+:TERM_W];
        end
      end

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [GROUP*SUM_W-1:0] group = group_terms[node*GROUP*SUM_W+:GROUP*SUM_W];

        always @(posedge clk) begin
          sum_reg[node*SUM_W+:SUM_W] <= (group[0+:SUM_W] + group[SUM_W+:SUM_W]) +
                                        (group[2*SUM_W+:SUM_W] + group[3*SUM_W+:SUM_W]);
        end
      end
    end
  endgenerate

  assign m_sum = g_level[LATENCY].sum_reg;

endmodule
