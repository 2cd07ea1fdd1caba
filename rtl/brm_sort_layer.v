`include "brm_defs.vh"

// One compare-exchange layer of a bitonic network. Places i and i + DIST are
// compared for every i with (i & DIST) == 0. The larger key goes to the lower
// place when (i & BLOCK) == 0, which makes that run descending, and to the
// upper place otherwise.
module brm_sort_layer #(
    parameter PLACES = 64,
    parameter BLOCK  = 2,
    parameter DIST   = 1,
    parameter KEY_W  = 26
) (
    input  wire [PLACES*KEY_W-1:0] s_key,
    output wire [PLACES*KEY_W-1:0] m_key
);

  genvar i;
  generate
    for (i = 0; i < PLACES; i = i + 1) begin : g_place
      if ((i & DIST) == 0) begin : g_pair
        localparam UPPER = i + DIST;
        localparam DESCENDING = (i & BLOCK) == 0;
        wire [KEY_W-1:0] low_key = s_key[KEY_W*i+:KEY_W];
        wire [KEY_W-1:0] high_key = s_key[KEY_W*UPPER+:KEY_W];
        wire swap = DESCENDING ? (high_key > low_key) : (low_key > high_key);

        assign m_key[KEY_W*i+:KEY_W] = swap ? high_key : low_key;
        assign m_key[KEY_W*UPPER+:KEY_W] = swap ? low_key : high_key;
      end
    end
  endgenerate

endmodule
