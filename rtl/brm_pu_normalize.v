// Leading-one position and left-normalized value of an unsigned word
module brm_pu_normalize #(
    parameter W     = 20,
    parameter POS_W = 5
) (
    input  wire [    W-1:0] value,
    output wire [    W-1:0] m_norm,
    output wire [POS_W-1:0] m_lead
);

  // The shifts go 2^(POS_W-1) down to 1, each taken when that many top bits
  // are zero, so every shift amount must stay below W.
  localparam integer TOP_INT = W - 1;
  localparam [POS_W-1:0] TOP = TOP_INT[POS_W-1:0];

  wire [W-1:0] stage_value[0:POS_W];
  wire [POS_W-1:0] shift;

  assign stage_value[0] = value;

  genvar k;
  generate
    for (k = 0; k < POS_W; k = k + 1) begin : g_stage
      localparam AMOUNT = 1 << (POS_W - 1 - k);
      wire top_zero = ~|stage_value[k][W-1-:AMOUNT];
      assign shift[POS_W-1-k] = top_zero;
      assign stage_value[k+1] = top_zero ? stage_value[k] << AMOUNT : stage_value[k];
    end
  endgenerate

  assign m_norm = stage_value[POS_W];
  assign m_lead = TOP - shift;

endmodule
