`include "brm_defs.vh"

// Jet sums of one event. The capture feeds one row of six candidates per cycle,
// and each lane takes the seed of its candidate's jet from the event's seed
// list, forms the distances to it and the two pT-weighted products. Every jet
// adds the contributions of the lanes that name it in a carry-save tree, then
// accumulates, and the finished sums are copied to the output registers at a
// fixed cycle after the seeds.
module brm_jet_sum #(
    parameter N_STREAMS = 6,
    parameter N_BEATS   = 48,
    parameter N_JETS    = 16
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    s_seed_valid,
    input  wire [                      N_JETS-1:0] s_seed_found,
    input  wire [           N_JETS*`BRM_ETA_W-1:0] s_seed_eta,
    input  wire [           N_JETS*`BRM_PHI_W-1:0] s_seed_phi,
    input  wire [                   `BRM_ID_W-1:0] s_seed_id,
    input  wire [            `BRM_JET_FLAGS_W-1:0] s_seed_flags,
    input  wire                                    s_seed_overflow,
    input  wire                                    s_feed_valid,
    input  wire [N_STREAMS*`BRM_JET_CAND_PT_W-1:0] s_feed_pt,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        N_STREAMS*`BRM_ETA_W-1:0] s_feed_eta,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        N_STREAMS*`BRM_PHI_W-1:0] s_feed_phi,
    input  wire [                   N_STREAMS-1:0] s_feed_joined,
    input  wire [  N_STREAMS*`BRM_JET_INDEX_W-1:0] s_feed_index,
    output wire                                    m_sum_valid,
    output wire [    N_JETS*`BRM_JET_PT_SUM_W-1:0] m_sum_pt,
    output wire [       N_JETS*`BRM_JET_MOM_W-1:0] m_sum_eta,
    output wire [       N_JETS*`BRM_JET_MOM_W-1:0] m_sum_phi,
    output wire [     N_JETS*`BRM_JET_COUNT_W-1:0] m_sum_count,
    output wire [                      N_JETS-1:0] m_sum_found,
    output wire [           N_JETS*`BRM_ETA_W-1:0] m_sum_seed_eta,
    output wire [           N_JETS*`BRM_PHI_W-1:0] m_sum_seed_phi,
    output wire [                   `BRM_ID_W-1:0] m_sum_id,
    output wire [            `BRM_JET_FLAGS_W-1:0] m_sum_flags,
    output wire                                    m_sum_overflow
);

  localparam ETA_W = `BRM_ETA_W;
  localparam PHI_W = `BRM_PHI_W;
  localparam ID_W = `BRM_ID_W;
  localparam FLAGS_W = `BRM_JET_FLAGS_W;
  localparam PT_W = `BRM_JET_CAND_PT_W;
  localparam INDEX_W = `BRM_JET_INDEX_W;
  localparam DIST_W = `BRM_JET_DIST_W;
  localparam SUM_W = `BRM_JET_PT_SUM_W;
  localparam MOM_W = `BRM_JET_MOM_W;
  localparam COUNT_W = `BRM_JET_COUNT_W;
  localparam DIFF_W = PHI_W + 1;
  localparam PROD_W = PT_W + DIST_W;
  localparam ROW_W = 32;
  localparam ROW_PT_W = PT_W + 3;
  localparam ROW_COUNT_W = 3;
  localparam TIMER_W = 6;
  localparam [TIMER_W-1:0] COPY_TIME = N_BEATS + 8;
  localparam signed [DIFF_W-1:0] PHI_LOW = -720;
  localparam signed [DIFF_W-1:0] PHI_HIGH = 719;
  localparam [DIST_W-1:0] TURN_LOW = 9'd416;  // 1440 modulo 512

  // Six signed terms to one, through four 3:2 compressor rows and one adder
  function [ROW_W-1:0] sum_six;
    input [6*ROW_W-1:0] terms;
    reg [ROW_W-1:0] t0, t1, t2, t3, t4, t5;
    reg [ROW_W-1:0] sum_a, carry_a, sum_b, carry_b, sum_c, carry_c, sum_d, carry_d;
    begin
      t0 = terms[0*ROW_W+:ROW_W];
      t1 = terms[1*ROW_W+:ROW_W];
      t2 = terms[2*ROW_W+:ROW_W];
      t3 = terms[3*ROW_W+:ROW_W];
      t4 = terms[4*ROW_W+:ROW_W];
      t5 = terms[5*ROW_W+:ROW_W];
      sum_a = t0 ^ t1 ^ t2;
      carry_a = {
        (t0[ROW_W-2:0] & t1[ROW_W-2:0]) | (t0[ROW_W-2:0] & t2[ROW_W-2:0]) |
                 (t1[ROW_W-2:0] & t2[ROW_W-2:0]),
        1'b0
      };
      sum_b = t3 ^ t4 ^ t5;
      carry_b = {
        (t3[ROW_W-2:0] & t4[ROW_W-2:0]) | (t3[ROW_W-2:0] & t5[ROW_W-2:0]) |
                 (t4[ROW_W-2:0] & t5[ROW_W-2:0]),
        1'b0
      };
      sum_c = sum_a ^ carry_a ^ sum_b;
      carry_c = {
        (sum_a[ROW_W-2:0] & carry_a[ROW_W-2:0]) | (sum_a[ROW_W-2:0] & sum_b[ROW_W-2:0]) |
                 (carry_a[ROW_W-2:0] & sum_b[ROW_W-2:0]),
        1'b0
      };
      sum_d = sum_c ^ carry_c ^ carry_b;
      carry_d = {
        (sum_c[ROW_W-2:0] & carry_c[ROW_W-2:0]) | (sum_c[ROW_W-2:0] & carry_b[ROW_W-2:0]) |
                 (carry_c[ROW_W-2:0] & carry_b[ROW_W-2:0]),
        1'b0
      };
      sum_six = sum_d + carry_d;
    end
  endfunction

  // Seeds and context of the event
  reg [N_JETS-1:0] seed_found_reg;
  reg [N_JETS*ETA_W-1:0] seed_eta_reg;
  reg [N_JETS*PHI_W-1:0] seed_phi_reg;
  reg [ID_W-1:0] id_reg;
  reg [FLAGS_W-1:0] flags_reg;
  reg overflow_reg;

  always @(posedge clk) begin
    if (s_seed_valid) begin
      seed_found_reg <= s_seed_found;
      seed_eta_reg   <= s_seed_eta;
      seed_phi_reg   <= s_seed_phi;
      id_reg         <= s_seed_id;
      flags_reg      <= s_seed_flags;
      overflow_reg   <= s_seed_overflow;
    end
  end

  genvar p, j;

  // Feed row register. Row 0 arrives with the seeds, so the row waits here
  // one cycle until the seed registers hold the new event.
  reg row_valid_reg;
  reg row_first_reg;
  reg [N_STREAMS*PT_W-1:0] row_pt_reg;
  reg [N_STREAMS*DIST_W-1:0] row_eta_reg;
  reg [N_STREAMS*PHI_W-1:0] row_phi_reg;
  reg [N_STREAMS-1:0] row_joined_reg;
  reg [N_STREAMS*INDEX_W-1:0] row_index_reg;

  always @(posedge clk) begin
    row_pt_reg     <= s_feed_pt;
    row_phi_reg    <= s_feed_phi;
    row_joined_reg <= s_feed_joined;
    row_index_reg  <= s_feed_index;
  end

  // Constituents are within 255 of their seed, so the low bits of eta give
  // the distance
  generate
    for (p = 0; p < N_STREAMS; p = p + 1) begin : g_row
      always @(posedge clk) begin
        row_eta_reg[p*DIST_W+:DIST_W] <= s_feed_eta[p*ETA_W+:DIST_W];
      end
    end
  endgenerate

  // Distances, products and the per-jet row sums
  reg dist_valid_reg;
  reg dist_first_reg;
  reg [N_STREAMS*PT_W-1:0] dist_pt_reg;
  reg [N_STREAMS*DIST_W-1:0] dist_eta_reg;
  reg [N_STREAMS*DIST_W-1:0] dist_phi_reg;
  reg [N_STREAMS*N_JETS-1:0] dist_select_reg;

  reg prod_valid_reg;
  reg prod_first_reg;
  reg [N_STREAMS*PT_W-1:0] prod_pt_reg;
  reg [N_STREAMS*PROD_W-1:0] prod_eta_reg;
  reg [N_STREAMS*PROD_W-1:0] prod_phi_reg;
  reg [N_STREAMS*N_JETS-1:0] prod_select_reg;

  generate
    for (p = 0; p < N_STREAMS; p = p + 1) begin : g_lane
      wire [INDEX_W-1:0] index = row_index_reg[p*INDEX_W+:INDEX_W];
      wire [DIST_W-1:0] eta = row_eta_reg[p*DIST_W+:DIST_W];
      wire [PHI_W-1:0] phi = row_phi_reg[p*PHI_W+:PHI_W];
      wire signed [31:0] slot = $signed({{(32 - INDEX_W) {1'b0}}, index});
      wire [DIST_W-1:0] seed_eta = seed_eta_reg[slot*ETA_W+:DIST_W];
      wire [PHI_W-1:0] seed_phi = seed_phi_reg[slot*PHI_W+:PHI_W];

      // Distances to the seed
      wire [DIST_W-1:0] eta_diff = eta - seed_eta;
      wire signed [DIFF_W-1:0] phi_diff = $signed(
          {phi[PHI_W-1], phi} - {seed_phi[PHI_W-1], seed_phi}
      );
      wire [DIST_W-1:0] phi_low = phi_diff[DIST_W-1:0];
      wire [DIST_W-1:0] phi_wrapped = (phi_diff < PHI_LOW) ? phi_low + TURN_LOW :
                                      (phi_diff > PHI_HIGH) ? phi_low - TURN_LOW : phi_low;

      // One-hot jet select, empty for a candidate that joined no jet
      wire [N_JETS-1:0] select = {{(N_JETS - 1) {1'b0}}, row_joined_reg[p]} << index;

      always @(posedge clk) begin
        dist_pt_reg[p*PT_W+:PT_W]         <= row_pt_reg[p*PT_W+:PT_W];
        dist_eta_reg[p*DIST_W+:DIST_W]    <= eta_diff;
        dist_phi_reg[p*DIST_W+:DIST_W]    <= phi_wrapped;
        dist_select_reg[p*N_JETS+:N_JETS] <= select;
      end

      // pT x deta and pT x dphi
      wire [PT_W-1:0] pt = dist_pt_reg[p*PT_W+:PT_W];
      wire [DIST_W-1:0] deta = dist_eta_reg[p*DIST_W+:DIST_W];
      wire [DIST_W-1:0] dphi = dist_phi_reg[p*DIST_W+:DIST_W];
      wire signed [PROD_W-1:0] pt_wide = $signed({{DIST_W{1'b0}}, pt});
      wire signed [PROD_W-1:0] deta_wide = $signed({{PT_W{deta[DIST_W-1]}}, deta});
      wire signed [PROD_W-1:0] dphi_wide = $signed({{PT_W{dphi[DIST_W-1]}}, dphi});
      wire signed [PROD_W-1:0] eta_product = pt_wide * deta_wide;
      wire signed [PROD_W-1:0] phi_product = pt_wide * dphi_wide;

      always @(posedge clk) begin
        prod_pt_reg[p*PT_W+:PT_W]         <= pt;
        prod_eta_reg[p*PROD_W+:PROD_W]    <= $unsigned(eta_product);
        prod_phi_reg[p*PROD_W+:PROD_W]    <= $unsigned(phi_product);
        prod_select_reg[p*N_JETS+:N_JETS] <= dist_select_reg[p*N_JETS+:N_JETS];
      end
    end
  endgenerate

  reg part_valid_reg;
  reg part_first_reg;
  reg [N_JETS*ROW_PT_W-1:0] part_pt_reg;
  reg [N_JETS*ROW_W-1:0] part_eta_reg;
  reg [N_JETS*ROW_W-1:0] part_phi_reg;
  reg [N_JETS*ROW_COUNT_W-1:0] part_count_reg;

  // Accumulators and output registers
  reg [N_JETS*SUM_W-1:0] acc_pt_reg;
  reg [N_JETS*MOM_W-1:0] acc_eta_reg;
  reg [N_JETS*MOM_W-1:0] acc_phi_reg;
  reg [N_JETS*COUNT_W-1:0] acc_count_reg;

  generate
    for (j = 0; j < N_JETS; j = j + 1) begin : g_jet
      reg [6*ROW_W-1:0] pt_terms;
      reg [6*ROW_W-1:0] eta_terms;
      reg [6*ROW_W-1:0] phi_terms;
      reg [ROW_COUNT_W-1:0] count;
      integer lane;

      // Masked contributions of the row
      always @(*) begin
        pt_terms  = {6 * ROW_W{1'b0}};
        eta_terms = {6 * ROW_W{1'b0}};
        phi_terms = {6 * ROW_W{1'b0}};
        count     = {ROW_COUNT_W{1'b0}};
        for (lane = 0; lane < N_STREAMS; lane = lane + 1) begin
          if (prod_select_reg[lane*N_JETS+j]) begin
            pt_terms[lane*ROW_W+:ROW_W] = {{(ROW_W - PT_W) {1'b0}}, prod_pt_reg[lane*PT_W+:PT_W]};
            eta_terms[lane*ROW_W+:ROW_W] = {
              {(ROW_W - PROD_W) {prod_eta_reg[lane*PROD_W+PROD_W-1]}},
              prod_eta_reg[lane*PROD_W+:PROD_W]
            };
            phi_terms[lane*ROW_W+:ROW_W] = {
              {(ROW_W - PROD_W) {prod_phi_reg[lane*PROD_W+PROD_W-1]}},
              prod_phi_reg[lane*PROD_W+:PROD_W]
            };
            count = count + 1'b1;
          end
        end
      end

      // The pT row sum has 23 bits and shares the tree of the signed sums
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_W-1:0] pt_row = sum_six(pt_terms);
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROW_W-1:0] eta_row = sum_six(eta_terms);
      wire [ROW_W-1:0] phi_row = sum_six(phi_terms);

      always @(posedge clk) begin
        part_pt_reg[j*ROW_PT_W+:ROW_PT_W]          <= pt_row[ROW_PT_W-1:0];
        part_eta_reg[j*ROW_W+:ROW_W]               <= eta_row;
        part_phi_reg[j*ROW_W+:ROW_W]               <= phi_row;
        part_count_reg[j*ROW_COUNT_W+:ROW_COUNT_W] <= count;
      end

      // Accumulate, the first row of an event loads
      wire [SUM_W-1:0] add_pt = {{(SUM_W - ROW_PT_W) {1'b0}}, part_pt_reg[j*ROW_PT_W+:ROW_PT_W]};
      wire [MOM_W-1:0] add_eta = {
        {(MOM_W - ROW_W) {part_eta_reg[j*ROW_W+ROW_W-1]}}, part_eta_reg[j*ROW_W+:ROW_W]
      };
      wire [MOM_W-1:0] add_phi = {
        {(MOM_W - ROW_W) {part_phi_reg[j*ROW_W+ROW_W-1]}}, part_phi_reg[j*ROW_W+:ROW_W]
      };
      wire [COUNT_W-1:0] add_count = {
        {(COUNT_W - ROW_COUNT_W) {1'b0}}, part_count_reg[j*ROW_COUNT_W+:ROW_COUNT_W]
      };

      always @(posedge clk) begin
        if (part_first_reg) begin
          acc_pt_reg[j*SUM_W+:SUM_W]        <= add_pt;
          acc_eta_reg[j*MOM_W+:MOM_W]       <= add_eta;
          acc_phi_reg[j*MOM_W+:MOM_W]       <= add_phi;
          acc_count_reg[j*COUNT_W+:COUNT_W] <= add_count;
        end else if (part_valid_reg) begin
          acc_pt_reg[j*SUM_W+:SUM_W]        <= acc_pt_reg[j*SUM_W+:SUM_W] + add_pt;
          acc_eta_reg[j*MOM_W+:MOM_W]       <= acc_eta_reg[j*MOM_W+:MOM_W] + add_eta;
          acc_phi_reg[j*MOM_W+:MOM_W]       <= acc_phi_reg[j*MOM_W+:MOM_W] + add_phi;
          acc_count_reg[j*COUNT_W+:COUNT_W] <= acc_count_reg[j*COUNT_W+:COUNT_W] + add_count;
        end
      end
    end
  endgenerate

  // Row valid and first flags
  always @(posedge clk) begin
    if (!rst_n) begin
      row_valid_reg  <= 1'b0;
      row_first_reg  <= 1'b0;
      dist_valid_reg <= 1'b0;
      dist_first_reg <= 1'b0;
      prod_valid_reg <= 1'b0;
      prod_first_reg <= 1'b0;
      part_valid_reg <= 1'b0;
      part_first_reg <= 1'b0;
    end else begin
      row_valid_reg  <= s_feed_valid;
      row_first_reg  <= s_seed_valid;
      dist_valid_reg <= row_valid_reg;
      dist_first_reg <= row_first_reg;
      prod_valid_reg <= dist_valid_reg;
      prod_first_reg <= dist_first_reg;
      part_valid_reg <= prod_valid_reg;
      part_first_reg <= prod_first_reg;
    end
  end

  // Copy to the output at a fixed cycle after the seeds
  reg [TIMER_W-1:0] timer_reg;
  reg sum_valid_reg;

  wire copy = (timer_reg == COPY_TIME);

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg     <= {TIMER_W{1'b0}};
      sum_valid_reg <= 1'b0;
    end else begin
      if (s_seed_valid) begin
        timer_reg <= {{(TIMER_W - 1) {1'b0}}, 1'b1};
      end else if (copy) begin
        timer_reg <= {TIMER_W{1'b0}};
      end else if (timer_reg != {TIMER_W{1'b0}}) begin
        timer_reg <= timer_reg + 1'b1;
      end
      sum_valid_reg <= copy;
    end
  end

  reg [N_JETS*SUM_W-1:0] sum_pt_reg;
  reg [N_JETS*MOM_W-1:0] sum_eta_reg;
  reg [N_JETS*MOM_W-1:0] sum_phi_reg;
  reg [N_JETS*COUNT_W-1:0] sum_count_reg;
  reg [N_JETS-1:0] sum_found_reg;
  reg [N_JETS*ETA_W-1:0] sum_seed_eta_reg;
  reg [N_JETS*PHI_W-1:0] sum_seed_phi_reg;
  reg [ID_W-1:0] sum_id_reg;
  reg [FLAGS_W-1:0] sum_flags_reg;
  reg sum_overflow_reg;

  always @(posedge clk) begin
    if (copy) begin
      sum_pt_reg       <= acc_pt_reg;
      sum_eta_reg      <= acc_eta_reg;
      sum_phi_reg      <= acc_phi_reg;
      sum_count_reg    <= acc_count_reg;
      sum_found_reg    <= seed_found_reg;
      sum_seed_eta_reg <= seed_eta_reg;
      sum_seed_phi_reg <= seed_phi_reg;
      sum_id_reg       <= id_reg;
      sum_flags_reg    <= flags_reg;
      sum_overflow_reg <= overflow_reg;
    end
  end

  assign m_sum_valid    = sum_valid_reg;
  assign m_sum_pt       = sum_pt_reg;
  assign m_sum_eta      = sum_eta_reg;
  assign m_sum_phi      = sum_phi_reg;
  assign m_sum_count    = sum_count_reg;
  assign m_sum_found    = sum_found_reg;
  assign m_sum_seed_eta = sum_seed_eta_reg;
  assign m_sum_seed_phi = sum_seed_phi_reg;
  assign m_sum_id       = sum_id_reg;
  assign m_sum_flags    = sum_flags_reg;
  assign m_sum_overflow = sum_overflow_reg;

endmodule
