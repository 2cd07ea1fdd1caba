`include "brm_defs.vh"

// Pipelined minimum of 2^LEVELS keys with the winner's input index. Nodes are
// numbered as a heap (node k has children 2k and 2k+1, inputs are nodes
// 2^LEVELS and up), every node is a register, so one tree level is resolved
// per cycle. A tie keeps the left child, which is the lower input index.
module brm_min_tree #(
    parameter KEY_W  = 24,
    parameter LEVELS = 4
) (
    input  wire                       clk,
    input  wire [(KEY_W<<LEVELS)-1:0] s_key,
    output wire [          KEY_W-1:0] m_key,
    output wire [         LEVELS-1:0] m_index
);

  localparam N_IN = 1 << LEVELS;

  wire [  2*N_IN*KEY_W-1:KEY_W] node_key;
  wire [2*N_IN*LEVELS-1:LEVELS] node_index;

  genvar k;
  generate
    for (k = N_IN; k < 2 * N_IN; k = k + 1) begin : g_leaf
      localparam integer INPUT = k - N_IN;
      assign node_key[k*KEY_W+:KEY_W] = s_key[INPUT*KEY_W+:KEY_W];
      assign node_index[k*LEVELS+:LEVELS] = INPUT[LEVELS-1:0];
    end

    for (k = 1; k < N_IN; k = k + 1) begin : g_node
      wire [KEY_W-1:0] left_key = node_key[2*k*KEY_W+:KEY_W];
      wire [KEY_W-1:0] right_key = node_key[(2*k+1)*KEY_W+:KEY_W];
      wire [LEVELS-1:0] left_index = node_index[2*k*LEVELS+:LEVELS];
      wire [LEVELS-1:0] right_index = node_index[(2*k+1)*LEVELS+:LEVELS];
      wire take_right = right_key < left_key;

      reg [KEY_W-1:0] key_reg;
      reg [LEVELS-1:0] index_reg;

      always @(posedge clk) begin
        key_reg   <= take_right ? right_key : left_key;
        index_reg <= take_right ? right_index : left_index;
      end

      assign node_key[k*KEY_W+:KEY_W] = key_reg;
      assign node_index[k*LEVELS+:LEVELS] = index_reg;
    end
  endgenerate

  assign m_key   = node_key[KEY_W+:KEY_W];
  assign m_index = node_index[LEVELS+:LEVELS];

endmodule
