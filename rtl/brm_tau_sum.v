`include "brm_defs.vh"

// Tau records of one event. Every mask beat of the cone picks the pT and
// charge of its half from the frozen bank, and pipelined trees of four-input
// adders reduce the masked pT sums and the three counts over the half's lanes.
// The two halves of a step are added into the step's record, which is written
// in place. The records are handed on at a fixed cycle after the cone is done.
module brm_tau_sum #(
    parameter N_CAND = 288,
    parameter N_TAUS = 8
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 s_mask_valid,
    input  wire                                 s_mask_half,
    input  wire [          `BRM_TAU_STEP_W-1:0] s_mask_step,
    input  wire [                 N_CAND/2-1:0] s_mask_prong,
    input  wire [                 N_CAND/2-1:0] s_mask_strip,
    input  wire [                 N_CAND/2-1:0] s_mask_iso,
    input  wire                                 s_step_found,
    input  wire [               `BRM_ETA_W-1:0] s_step_eta,
    input  wire [               `BRM_PHI_W-1:0] s_step_phi,
    input  wire [N_CAND*`BRM_JET_CAND_PT_W-1:0] s_bank_pt,
    input  wire [                   N_CAND-1:0] s_bank_charge,
    input  wire                                 s_done,
    input  wire [                `BRM_ID_W-1:0] s_done_id,
    input  wire [         `BRM_JET_FLAGS_W-1:0] s_done_flags,
    input  wire [       `BRM_TAU_ISO_REL_W-1:0] s_done_iso_rel,
    input  wire                                 s_done_overflow,
    output wire                                 m_rec_valid,
    output wire [                   N_TAUS-1:0] m_rec_found,
    output wire [        N_TAUS*`BRM_ETA_W-1:0] m_rec_eta,
    output wire [        N_TAUS*`BRM_PHI_W-1:0] m_rec_phi,
    output wire [    N_TAUS*`BRM_TAU_SUM_W-1:0] m_rec_pt,
    output wire [    N_TAUS*`BRM_TAU_SUM_W-1:0] m_rec_iso,
    output wire [  N_TAUS*`BRM_TAU_COUNT_W-1:0] m_rec_prongs,
    output wire [  N_TAUS*`BRM_TAU_COUNT_W-1:0] m_rec_strips,
    output wire [ N_TAUS*`BRM_TAU_CHARGE_W-1:0] m_rec_charge,
    output wire [                `BRM_ID_W-1:0] m_rec_id,
    output wire [         `BRM_JET_FLAGS_W-1:0] m_rec_flags,
    output wire [       `BRM_TAU_ISO_REL_W-1:0] m_rec_iso_rel,
    output wire                                 m_rec_overflow
);

  localparam ETA_W = `BRM_ETA_W;
  localparam PHI_W = `BRM_PHI_W;
  localparam ID_W = `BRM_ID_W;
  localparam FLAGS_W = `BRM_JET_FLAGS_W;
  localparam REL_W = `BRM_TAU_ISO_REL_W;
  localparam STEP_W = `BRM_TAU_STEP_W;
  localparam PT_W = `BRM_JET_CAND_PT_W;
  localparam SUM_W = `BRM_TAU_SUM_W;
  localparam COUNT_W = `BRM_TAU_COUNT_W;
  localparam CHARGE_W = `BRM_TAU_CHARGE_W;
  localparam HALF = N_CAND / 2;

  // Four levels of four-input adders cover a half of up to 256 lanes
  localparam GROUP = 4;
  localparam N1 = (HALF + GROUP - 1) / GROUP;
  localparam N2 = (N1 + GROUP - 1) / GROUP;
  localparam N3 = (N2 + GROUP - 1) / GROUP;
  localparam PW1 = PT_W + 2;
  localparam PW2 = PW1 + 2;
  localparam PW3 = PW2 + 2;
  localparam PW4 = PW3 + 2;
  localparam CW1 = 3;
  localparam CW2 = CW1 + 2;
  localparam CW3 = CW2 + 2;
  localparam CW4 = CW3 + 2;

  // Mask beat tag, carried beside the trees
  localparam TAG_W = 1 + STEP_W + 1 + ETA_W + PHI_W;
  localparam STAGES = 6;
  localparam DONE_DELAY = 9;

  genvar g, t, k;

  // Lane stage: the half select and the beat's masks
  reg [HALF*PT_W-1:0] lane_pt_reg;
  reg [HALF-1:0] lane_charge_reg;
  reg [HALF-1:0] lane_prong_reg;
  reg [HALF-1:0] lane_strip_reg;
  reg [HALF-1:0] lane_iso_reg;

  always @(posedge clk) begin
    lane_pt_reg     <= s_mask_half ? s_bank_pt[HALF*PT_W+:HALF*PT_W] : s_bank_pt[0+:HALF*PT_W];
    lane_charge_reg <= s_mask_half ? s_bank_charge[HALF+:HALF] : s_bank_charge[0+:HALF];
    lane_prong_reg  <= s_mask_prong;
    lane_strip_reg  <= s_mask_strip;
    lane_iso_reg    <= s_mask_iso;
  end

  // Level 1, masked lanes
  reg [N1*PW1-1:0] level1_prong_reg;
  reg [N1*PW1-1:0] level1_strip_reg;
  reg [N1*PW1-1:0] level1_iso_reg;
  reg [N1*CW1-1:0] level1_prongs_reg;
  reg [N1*CW1-1:0] level1_strips_reg;
  reg [N1*CW1-1:0] level1_negative_reg;

  generate
    for (g = 0; g < N1; g = g + 1) begin : g_level1
      wire [GROUP*PW1-1:0] prong;
      wire [GROUP*PW1-1:0] strip;
      wire [GROUP*PW1-1:0] iso;
      wire [GROUP*CW1-1:0] prongs;
      wire [GROUP*CW1-1:0] strips;
      wire [GROUP*CW1-1:0] negative;

      for (t = 0; t < GROUP; t = t + 1) begin : g_term
        if (GROUP * g + t < HALF) begin : g_lane
          localparam LANE = GROUP * g + t;
          wire [PT_W-1:0] pt = lane_pt_reg[LANE*PT_W+:PT_W];
          wire is_prong = lane_prong_reg[LANE];
          wire is_strip = lane_strip_reg[LANE];
          wire is_iso = lane_iso_reg[LANE];

          assign prong[t*PW1+:PW1] = {2'b00, pt & {PT_W{is_prong}}};
          assign strip[t*PW1+:PW1] = {2'b00, pt & {PT_W{is_strip}}};
          assign iso[t*PW1+:PW1] = {2'b00, pt & {PT_W{is_iso}}};
          assign prongs[t*CW1+:CW1] = {2'b00, is_prong};
          assign strips[t*CW1+:CW1] = {2'b00, is_strip};
          assign negative[t*CW1+:CW1] = {2'b00, is_prong & lane_charge_reg[LANE]};
        end else begin : g_pad
          assign prong[t*PW1+:PW1] = {PW1{1'b0}};
          assign strip[t*PW1+:PW1] = {PW1{1'b0}};
          assign iso[t*PW1+:PW1] = {PW1{1'b0}};
          assign prongs[t*CW1+:CW1] = {CW1{1'b0}};
          assign strips[t*CW1+:CW1] = {CW1{1'b0}};
          assign negative[t*CW1+:CW1] = {CW1{1'b0}};
        end
      end

      always @(posedge clk) begin
        level1_prong_reg[g*PW1+:PW1] <= (prong[0+:PW1] + prong[PW1+:PW1]) +
                                        (prong[2*PW1+:PW1] + prong[3*PW1+:PW1]);
        level1_strip_reg[g*PW1+:PW1] <= (strip[0+:PW1] + strip[PW1+:PW1]) +
                                        (strip[2*PW1+:PW1] + strip[3*PW1+:PW1]);
        level1_iso_reg[g*PW1+:PW1] <= (iso[0+:PW1] + iso[PW1+:PW1]) +
                                      (iso[2*PW1+:PW1] + iso[3*PW1+:PW1]);
        level1_prongs_reg[g*CW1+:CW1] <= (prongs[0+:CW1] + prongs[CW1+:CW1]) +
                                         (prongs[2*CW1+:CW1] + prongs[3*CW1+:CW1]);
        level1_strips_reg[g*CW1+:CW1] <= (strips[0+:CW1] + strips[CW1+:CW1]) +
                                         (strips[2*CW1+:CW1] + strips[3*CW1+:CW1]);
        level1_negative_reg[g*CW1+:CW1] <= (negative[0+:CW1] + negative[CW1+:CW1]) +
                                           (negative[2*CW1+:CW1] + negative[3*CW1+:CW1]);
      end
    end
  endgenerate

  // Level 2
  reg [N2*PW2-1:0] level2_prong_reg;
  reg [N2*PW2-1:0] level2_strip_reg;
  reg [N2*PW2-1:0] level2_iso_reg;
  reg [N2*CW2-1:0] level2_prongs_reg;
  reg [N2*CW2-1:0] level2_strips_reg;
  reg [N2*CW2-1:0] level2_negative_reg;

  generate
    for (g = 0; g < N2; g = g + 1) begin : g_level2
      wire [GROUP*PW2-1:0] prong;
      wire [GROUP*PW2-1:0] strip;
      wire [GROUP*PW2-1:0] iso;
      wire [GROUP*CW2-1:0] prongs;
      wire [GROUP*CW2-1:0] strips;
      wire [GROUP*CW2-1:0] negative;

      for (t = 0; t < GROUP; t = t + 1) begin : g_term
        if (GROUP * g + t < N1) begin : g_used
          localparam INDEX = GROUP * g + t;
          assign prong[t*PW2+:PW2] = {2'b00, level1_prong_reg[INDEX*PW1+:PW1]};
          assign strip[t*PW2+:PW2] = {2'b00, level1_strip_reg[INDEX*PW1+:PW1]};
          assign iso[t*PW2+:PW2] = {2'b00, level1_iso_reg[INDEX*PW1+:PW1]};
          assign prongs[t*CW2+:CW2] = {2'b00, level1_prongs_reg[INDEX*CW1+:CW1]};
          assign strips[t*CW2+:CW2] = {2'b00, level1_strips_reg[INDEX*CW1+:CW1]};
          assign negative[t*CW2+:CW2] = {2'b00, level1_negative_reg[INDEX*CW1+:CW1]};
        end else begin : g_pad
          assign prong[t*PW2+:PW2] = {PW2{1'b0}};
          assign strip[t*PW2+:PW2] = {PW2{1'b0}};
          assign iso[t*PW2+:PW2] = {PW2{1'b0}};
          assign prongs[t*CW2+:CW2] = {CW2{1'b0}};
          assign strips[t*CW2+:CW2] = {CW2{1'b0}};
          assign negative[t*CW2+:CW2] = {CW2{1'b0}};
        end
      end

      always @(posedge clk) begin
        level2_prong_reg[g*PW2+:PW2] <= (prong[0+:PW2] + prong[PW2+:PW2]) +
                                        (prong[2*PW2+:PW2] + prong[3*PW2+:PW2]);
        level2_strip_reg[g*PW2+:PW2] <= (strip[0+:PW2] + strip[PW2+:PW2]) +
                                        (strip[2*PW2+:PW2] + strip[3*PW2+:PW2]);
        level2_iso_reg[g*PW2+:PW2] <= (iso[0+:PW2] + iso[PW2+:PW2]) +
                                      (iso[2*PW2+:PW2] + iso[3*PW2+:PW2]);
        level2_prongs_reg[g*CW2+:CW2] <= (prongs[0+:CW2] + prongs[CW2+:CW2]) +
                                         (prongs[2*CW2+:CW2] + prongs[3*CW2+:CW2]);
        level2_strips_reg[g*CW2+:CW2] <= (strips[0+:CW2] + strips[CW2+:CW2]) +
                                         (strips[2*CW2+:CW2] + strips[3*CW2+:CW2]);
        level2_negative_reg[g*CW2+:CW2] <= (negative[0+:CW2] + negative[CW2+:CW2]) +
                                           (negative[2*CW2+:CW2] + negative[3*CW2+:CW2]);
      end
    end
  endgenerate

  // Level 3
  reg [N3*PW3-1:0] level3_prong_reg;
  reg [N3*PW3-1:0] level3_strip_reg;
  reg [N3*PW3-1:0] level3_iso_reg;
  reg [N3*CW3-1:0] level3_prongs_reg;
  reg [N3*CW3-1:0] level3_strips_reg;
  reg [N3*CW3-1:0] level3_negative_reg;

  generate
    for (g = 0; g < N3; g = g + 1) begin : g_level3
      wire [GROUP*PW3-1:0] prong;
      wire [GROUP*PW3-1:0] strip;
      wire [GROUP*PW3-1:0] iso;
      wire [GROUP*CW3-1:0] prongs;
      wire [GROUP*CW3-1:0] strips;
      wire [GROUP*CW3-1:0] negative;

      for (t = 0; t < GROUP; t = t + 1) begin : g_term
        if (GROUP * g + t < N2) begin : g_used
          localparam INDEX = GROUP * g + t;
          assign prong[t*PW3+:PW3] = {2'b00, level2_prong_reg[INDEX*PW2+:PW2]};
          assign strip[t*PW3+:PW3] = {2'b00, level2_strip_reg[INDEX*PW2+:PW2]};
          assign iso[t*PW3+:PW3] = {2'b00, level2_iso_reg[INDEX*PW2+:PW2]};
          assign prongs[t*CW3+:CW3] = {2'b00, level2_prongs_reg[INDEX*CW2+:CW2]};
          assign strips[t*CW3+:CW3] = {2'b00, level2_strips_reg[INDEX*CW2+:CW2]};
          assign negative[t*CW3+:CW3] = {2'b00, level2_negative_reg[INDEX*CW2+:CW2]};
        end else begin : g_pad
          assign prong[t*PW3+:PW3] = {PW3{1'b0}};
          assign strip[t*PW3+:PW3] = {PW3{1'b0}};
          assign iso[t*PW3+:PW3] = {PW3{1'b0}};
          assign prongs[t*CW3+:CW3] = {CW3{1'b0}};
          assign strips[t*CW3+:CW3] = {CW3{1'b0}};
          assign negative[t*CW3+:CW3] = {CW3{1'b0}};
        end
      end

      always @(posedge clk) begin
        level3_prong_reg[g*PW3+:PW3] <= (prong[0+:PW3] + prong[PW3+:PW3]) +
                                        (prong[2*PW3+:PW3] + prong[3*PW3+:PW3]);
        level3_strip_reg[g*PW3+:PW3] <= (strip[0+:PW3] + strip[PW3+:PW3]) +
                                        (strip[2*PW3+:PW3] + strip[3*PW3+:PW3]);
        level3_iso_reg[g*PW3+:PW3] <= (iso[0+:PW3] + iso[PW3+:PW3]) +
                                      (iso[2*PW3+:PW3] + iso[3*PW3+:PW3]);
        level3_prongs_reg[g*CW3+:CW3] <= (prongs[0+:CW3] + prongs[CW3+:CW3]) +
                                         (prongs[2*CW3+:CW3] + prongs[3*CW3+:CW3]);
        level3_strips_reg[g*CW3+:CW3] <= (strips[0+:CW3] + strips[CW3+:CW3]) +
                                         (strips[2*CW3+:CW3] + strips[3*CW3+:CW3]);
        level3_negative_reg[g*CW3+:CW3] <= (negative[0+:CW3] + negative[CW3+:CW3]) +
                                           (negative[2*CW3+:CW3] + negative[3*CW3+:CW3]);
      end
    end
  endgenerate

  // Level 4, the sums of one half
  reg [PW4-1:0] level4_prong_reg;
  reg [PW4-1:0] level4_strip_reg;
  reg [PW4-1:0] level4_iso_reg;
  reg [CW4-1:0] level4_prongs_reg;
  reg [CW4-1:0] level4_strips_reg;
  reg [CW4-1:0] level4_negative_reg;

  wire [GROUP*PW4-1:0] top_prong;
  wire [GROUP*PW4-1:0] top_strip;
  wire [GROUP*PW4-1:0] top_iso;
  wire [GROUP*CW4-1:0] top_prongs;
  wire [GROUP*CW4-1:0] top_strips;
  wire [GROUP*CW4-1:0] top_negative;

  generate
    for (t = 0; t < GROUP; t = t + 1) begin : g_level4
      if (t < N3) begin : g_used
        assign top_prong[t*PW4+:PW4] = {2'b00, level3_prong_reg[t*PW3+:PW3]};
        assign top_strip[t*PW4+:PW4] = {2'b00, level3_strip_reg[t*PW3+:PW3]};
        assign top_iso[t*PW4+:PW4] = {2'b00, level3_iso_reg[t*PW3+:PW3]};
        assign top_prongs[t*CW4+:CW4] = {2'b00, level3_prongs_reg[t*CW3+:CW3]};
        assign top_strips[t*CW4+:CW4] = {2'b00, level3_strips_reg[t*CW3+:CW3]};
        assign top_negative[t*CW4+:CW4] = {2'b00, level3_negative_reg[t*CW3+:CW3]};
      end else begin : g_pad
        assign top_prong[t*PW4+:PW4] = {PW4{1'b0}};
        assign top_strip[t*PW4+:PW4] = {PW4{1'b0}};
        assign top_iso[t*PW4+:PW4] = {PW4{1'b0}};
        assign top_prongs[t*CW4+:CW4] = {CW4{1'b0}};
        assign top_strips[t*CW4+:CW4] = {CW4{1'b0}};
        assign top_negative[t*CW4+:CW4] = {CW4{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    level4_prong_reg <= (top_prong[0+:PW4] + top_prong[PW4+:PW4]) +
                        (top_prong[2*PW4+:PW4] + top_prong[3*PW4+:PW4]);
    level4_strip_reg <= (top_strip[0+:PW4] + top_strip[PW4+:PW4]) +
                        (top_strip[2*PW4+:PW4] + top_strip[3*PW4+:PW4]);
    level4_iso_reg <= (top_iso[0+:PW4] + top_iso[PW4+:PW4]) +
                      (top_iso[2*PW4+:PW4] + top_iso[3*PW4+:PW4]);
    level4_prongs_reg <= (top_prongs[0+:CW4] + top_prongs[CW4+:CW4]) +
                         (top_prongs[2*CW4+:CW4] + top_prongs[3*CW4+:CW4]);
    level4_strips_reg <= (top_strips[0+:CW4] + top_strips[CW4+:CW4]) +
                         (top_strips[2*CW4+:CW4] + top_strips[3*CW4+:CW4]);
    level4_negative_reg <= (top_negative[0+:CW4] + top_negative[CW4+:CW4]) +
                           (top_negative[2*CW4+:CW4] + top_negative[3*CW4+:CW4]);
  end

  // Beat valid and tag through the stages
  reg [STAGES-1:0] valid_reg;
  reg [STAGES*TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], s_mask_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg <= {
      tag_reg[(STAGES-1)*TAG_W-1:0], s_mask_half, s_mask_step, s_step_found, s_step_eta, s_step_phi
    };
  end

  wire half_valid = valid_reg[4];
  wire [TAG_W-1:0] half_tag = tag_reg[4*TAG_W+:TAG_W];
  wire second_half = half_tag[TAG_W-1];

  // First half held until the second arrives
  reg [PW4-1:0] hold_prong_reg;
  reg [PW4-1:0] hold_strip_reg;
  reg [PW4-1:0] hold_iso_reg;
  reg [CW4-1:0] hold_prongs_reg;
  reg [CW4-1:0] hold_strips_reg;
  reg [CW4-1:0] hold_negative_reg;

  always @(posedge clk) begin
    if (half_valid & ~second_half) begin
      hold_prong_reg    <= level4_prong_reg;
      hold_strip_reg    <= level4_strip_reg;
      hold_iso_reg      <= level4_iso_reg;
      hold_prongs_reg   <= level4_prongs_reg;
      hold_strips_reg   <= level4_strips_reg;
      hold_negative_reg <= level4_negative_reg;
    end
  end

  // Step sums of both halves
  wire [SUM_W-1:0] pt_sum = ({1'b0, hold_prong_reg} + {1'b0, hold_strip_reg}) +
                            ({1'b0, level4_prong_reg} + {1'b0, level4_strip_reg});
  wire [SUM_W-1:0] iso_sum = {1'b0, hold_iso_reg} + {1'b0, level4_iso_reg};
  wire [COUNT_W-1:0] prongs_sum = hold_prongs_reg + level4_prongs_reg;
  wire [COUNT_W-1:0] strips_sum = hold_strips_reg + level4_strips_reg;
  wire [COUNT_W-1:0] negative_sum = hold_negative_reg + level4_negative_reg;
  wire [CHARGE_W-1:0] charge_sum = {1'b0, prongs_sum} - {negative_sum, 1'b0};

  reg [SUM_W-1:0] step_pt_reg;
  reg [SUM_W-1:0] step_iso_reg;
  reg [COUNT_W-1:0] step_prongs_reg;
  reg [COUNT_W-1:0] step_strips_reg;
  reg [CHARGE_W-1:0] step_charge_reg;

  always @(posedge clk) begin
    step_pt_reg     <= pt_sum;
    step_iso_reg    <= iso_sum;
    step_prongs_reg <= prongs_sum;
    step_strips_reg <= strips_sum;
    step_charge_reg <= charge_sum;
  end

  // Record write, in place by step. The next event's first write comes at least
  // 13 cycles after m_rec_valid, and the output unit copies the records at
  // m_rec_valid, so one set of records is enough.
  wire [TAG_W-1:0] step_tag = tag_reg[5*TAG_W+:TAG_W];
  wire record_write = valid_reg[5] & step_tag[TAG_W-1];
  wire [STEP_W-1:0] record_step = step_tag[TAG_W-2-:STEP_W];
  wire record_found = step_tag[ETA_W+PHI_W];
  wire [ETA_W-1:0] record_eta = step_tag[PHI_W+:ETA_W];
  wire [PHI_W-1:0] record_phi = step_tag[0+:PHI_W];

  reg [N_TAUS-1:0] rec_found_reg;
  reg [N_TAUS*ETA_W-1:0] rec_eta_reg;
  reg [N_TAUS*PHI_W-1:0] rec_phi_reg;
  reg [N_TAUS*SUM_W-1:0] rec_pt_reg;
  reg [N_TAUS*SUM_W-1:0] rec_iso_reg;
  reg [N_TAUS*COUNT_W-1:0] rec_prongs_reg;
  reg [N_TAUS*COUNT_W-1:0] rec_strips_reg;
  reg [N_TAUS*CHARGE_W-1:0] rec_charge_reg;

  generate
    for (k = 0; k < N_TAUS; k = k + 1) begin : g_record
      localparam [STEP_W-1:0] STEP = k;

      always @(posedge clk) begin
        if (record_write && record_step == STEP) begin
          rec_found_reg[k]                     <= record_found;
          rec_eta_reg[k*ETA_W+:ETA_W]          <= record_eta;
          rec_phi_reg[k*PHI_W+:PHI_W]          <= record_phi;
          rec_pt_reg[k*SUM_W+:SUM_W]           <= step_pt_reg;
          rec_iso_reg[k*SUM_W+:SUM_W]          <= step_iso_reg;
          rec_prongs_reg[k*COUNT_W+:COUNT_W]   <= step_prongs_reg;
          rec_strips_reg[k*COUNT_W+:COUNT_W]   <= step_strips_reg;
          rec_charge_reg[k*CHARGE_W+:CHARGE_W] <= step_charge_reg;
        end
      end
    end
  endgenerate

  // Event context and the hand-off
  reg [ID_W-1:0] id_reg;
  reg [FLAGS_W-1:0] flags_reg;
  reg [REL_W-1:0] iso_rel_reg;
  reg overflow_reg;
  reg [DONE_DELAY-1:0] done_reg;

  always @(posedge clk) begin
    if (s_done) begin
      id_reg       <= s_done_id;
      flags_reg    <= s_done_flags;
      iso_rel_reg  <= s_done_iso_rel;
      overflow_reg <= s_done_overflow;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= {DONE_DELAY{1'b0}};
    end else begin
      done_reg <= {done_reg[DONE_DELAY-2:0], s_done};
    end
  end

  assign m_rec_valid    = done_reg[DONE_DELAY-1];
  assign m_rec_found    = rec_found_reg;
  assign m_rec_eta      = rec_eta_reg;
  assign m_rec_phi      = rec_phi_reg;
  assign m_rec_pt       = rec_pt_reg;
  assign m_rec_iso      = rec_iso_reg;
  assign m_rec_prongs   = rec_prongs_reg;
  assign m_rec_strips   = rec_strips_reg;
  assign m_rec_charge   = rec_charge_reg;
  assign m_rec_id       = id_reg;
  assign m_rec_flags    = flags_reg;
  assign m_rec_iso_rel  = iso_rel_reg;
  assign m_rec_overflow = overflow_reg;

endmodule
