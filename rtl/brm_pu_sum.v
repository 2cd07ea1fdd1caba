`include "brm_defs.vh"

// Saturating sum of the 24 lane terms of one neutral. A carry-save tree of
// seven 3:2 levels takes two cycles (four levels, then three), and the third
// cycle adds the final pair and saturates at 2^48 - 1.
module brm_pu_sum (
    input  wire                                  clk,
    input  wire [`BRM_CAP_TRK*`BRM_PU_SUM_W-1:0] s_term,
    output wire [             `BRM_PU_SUM_W-1:0] m_sum
);

  localparam N_TERMS = `BRM_CAP_TRK;
  localparam TERM_W = `BRM_PU_SUM_W;
  // 24 terms below 2^48 sum to below 2^53
  localparam ACC_W = TERM_W + 5;
  localparam LEVELS = 7;
  localparam FIRST_LEVELS = 4;

  // Vectors left after a number of 3:2 levels
  function integer reduced;
    input integer count;
    input integer levels;
    integer step;
    begin
      reduced = count;
      for (step = 0; step < levels; step = step + 1) begin
        reduced = 2 * (reduced / 3) + reduced % 3;
      end
    end
  endfunction

  // Level k holds its vectors at the bottom, the slots above are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N_TERMS*ACC_W-1:0] level_vec[0:LEVELS];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar level, i;
  generate
    for (i = 0; i < N_TERMS; i = i + 1) begin : g_in
      assign level_vec[0][ACC_W*i+:ACC_W] = {{(ACC_W - TERM_W) {1'b0}}, s_term[TERM_W*i+:TERM_W]};
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam N_IN = reduced(N_TERMS, level);
      localparam N_GROUPS = N_IN / 3;
      localparam N_OUT = reduced(N_TERMS, level + 1);
      /* verilator lint_off UNUSEDSIGNAL */
      wire [N_TERMS*ACC_W-1:0] next;
      /* verilator lint_on UNUSEDSIGNAL */

      // 3:2 compressors
      for (i = 0; i < N_GROUPS; i = i + 1) begin : g_csa
        wire [ACC_W-1:0] a = level_vec[level][ACC_W*(3*i)+:ACC_W];
        wire [ACC_W-1:0] b = level_vec[level][ACC_W*(3*i+1)+:ACC_W];
        wire [ACC_W-1:0] c = level_vec[level][ACC_W*(3*i+2)+:ACC_W];
        /* verilator lint_off UNUSEDSIGNAL */
        wire [ACC_W-1:0] carry = (a & b) | (a & c) | (b & c);
        /* verilator lint_on UNUSEDSIGNAL */
        assign next[ACC_W*(2*i)+:ACC_W]   = a ^ b ^ c;
        assign next[ACC_W*(2*i+1)+:ACC_W] = {carry[ACC_W-2:0], 1'b0};
      end

      // Leftover vectors pass through
      for (i = 3 * N_GROUPS; i < N_IN; i = i + 1) begin : g_pass
        assign next[ACC_W*(2*N_GROUPS+i-3*N_GROUPS)+:ACC_W] = level_vec[level][ACC_W*i+:ACC_W];
      end
      assign next[N_TERMS*ACC_W-1:N_OUT*ACC_W] = {((N_TERMS - N_OUT) * ACC_W) {1'b0}};

      // Registers after the first cycle's levels and after the last level
      if (level == FIRST_LEVELS - 1 || level == LEVELS - 1) begin : g_reg
        reg [N_OUT*ACC_W-1:0] next_reg;

        always @(posedge clk) begin
          next_reg <= next[N_OUT*ACC_W-1:0];
        end

        assign level_vec[level+1] = {{((N_TERMS - N_OUT) * ACC_W) {1'b0}}, next_reg};
      end else begin : g_wire
        assign level_vec[level+1] = next;
      end
    end
  endgenerate

  // Final add and saturation
  wire [ ACC_W-1:0] total = level_vec[LEVELS][ACC_W-1:0] + level_vec[LEVELS][2*ACC_W-1:ACC_W];
  reg  [TERM_W-1:0] sum_reg;

  always @(posedge clk) begin
    sum_reg <= |total[ACC_W-1:TERM_W] ? {TERM_W{1'b1}} : total[TERM_W-1:0];
  end

  assign m_sum = sum_reg;

endmodule
