`include "brm_defs.vh"

// Tau records of one event. Every mask beat of the cone picks the pT and
// charge of its half from the frozen bank, and six adder trees reduce the
// masked pT sums and the three counts over the half's lanes. The two halves of
// a step are added into the step's record, which is written in place, and the
// records are handed on at the fixed cycle of the schedule.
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

  `include "brm_add_tree.vh"

  // Lane stage, tree levels and step stage
  localparam TREE_LATENCY = brm_add_tree_levels(HALF);
  localparam STAGES = TREE_LATENCY + 2;
  localparam HALF_STAGE = STAGES - 2;
  localparam STEP_STAGE = STAGES - 1;
  localparam HALF_PT_W = SUM_W - 1;

  // Mask beat tag, carried beside the trees
  localparam TAG_W = 1 + STEP_W + 1 + ETA_W + PHI_W;

  // Hand-off schedule in cycles from J. The second mask beat of step k comes
  // in S + 3 and its record is written STAGES + 1 cycles later, and s_done
  // comes with the seed after the last step.
  localparam STEP0 = `BRM_TAU_T_STEP0;
  localparam STEP_CYCLES = `BRM_TAU_STEP_CYCLES;
  localparam HAND_OFF = `BRM_TAU_T_RECORD;
  localparam LAST_RECORD = STEP0 + STEP_CYCLES * (N_TAUS - 1) + 3 + STAGES + 1;
  localparam NEXT_RECORD = `BRM_EVENT_PERIOD + STEP0 + 3 + STAGES + 1;
  localparam DONE_CYCLE = STEP0 + STEP_CYCLES * N_TAUS;
  localparam DONE_DELAY = HAND_OFF - DONE_CYCLE;

  // Verilog-2005 has no $error, so a bad parameter set instantiates a module that does not exist
  generate
    if (LAST_RECORD > HAND_OFF || NEXT_RECORD <= HAND_OFF || DONE_DELAY < 2) begin : g_bad_parameters
      brm_tau_sum_bad_parameters u_bad_parameters ();
    end
  endgenerate

  genvar lane, k;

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

  // Masked lanes
  wire [HALF*PT_W-1:0] prong_pt;
  wire [HALF*PT_W-1:0] strip_pt;
  wire [HALF*PT_W-1:0] iso_pt;
  wire [HALF-1:0] negative = lane_prong_reg & lane_charge_reg;

  generate
    for (lane = 0; lane < HALF; lane = lane + 1) begin : g_lane
      wire [PT_W-1:0] pt = lane_pt_reg[lane*PT_W+:PT_W];

      assign prong_pt[lane*PT_W+:PT_W] = pt & {PT_W{lane_prong_reg[lane]}};
      assign strip_pt[lane*PT_W+:PT_W] = pt & {PT_W{lane_strip_reg[lane]}};
      assign iso_pt[lane*PT_W+:PT_W]   = pt & {PT_W{lane_iso_reg[lane]}};
    end
  endgenerate

  // Sums of one half
  wire [HALF_PT_W-1:0] half_prong_pt;
  wire [HALF_PT_W-1:0] half_strip_pt;
  wire [HALF_PT_W-1:0] half_iso_pt;
  wire [  COUNT_W-1:0] half_prongs;
  wire [  COUNT_W-1:0] half_strips;
  wire [  COUNT_W-1:0] half_negative;

  brm_add_tree #(
      .N    (HALF),
      .IN_W (PT_W),
      .OUT_W(HALF_PT_W)
  ) u_prong_pt (
      .clk   (clk),
      .s_data(prong_pt),
      .m_sum (half_prong_pt)
  );

  brm_add_tree #(
      .N    (HALF),
      .IN_W (PT_W),
      .OUT_W(HALF_PT_W)
  ) u_strip_pt (
      .clk   (clk),
      .s_data(strip_pt),
      .m_sum (half_strip_pt)
  );

  brm_add_tree #(
      .N    (HALF),
      .IN_W (PT_W),
      .OUT_W(HALF_PT_W)
  ) u_iso_pt (
      .clk   (clk),
      .s_data(iso_pt),
      .m_sum (half_iso_pt)
  );

  brm_add_tree #(
      .N    (HALF),
      .IN_W (1),
      .OUT_W(COUNT_W)
  ) u_prongs (
      .clk   (clk),
      .s_data(lane_prong_reg),
      .m_sum (half_prongs)
  );

  brm_add_tree #(
      .N    (HALF),
      .IN_W (1),
      .OUT_W(COUNT_W)
  ) u_strips (
      .clk   (clk),
      .s_data(lane_strip_reg),
      .m_sum (half_strips)
  );

  brm_add_tree #(
      .N    (HALF),
      .IN_W (1),
      .OUT_W(COUNT_W)
  ) u_negative (
      .clk   (clk),
      .s_data(negative),
      .m_sum (half_negative)
  );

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

  wire half_valid = valid_reg[HALF_STAGE];
  wire [TAG_W-1:0] half_tag = tag_reg[HALF_STAGE*TAG_W+:TAG_W];
  wire second_half = half_tag[TAG_W-1];

  // First half held until the second arrives
  reg [HALF_PT_W-1:0] hold_prong_reg;
  reg [HALF_PT_W-1:0] hold_strip_reg;
  reg [HALF_PT_W-1:0] hold_iso_reg;
  reg [COUNT_W-1:0] hold_prongs_reg;
  reg [COUNT_W-1:0] hold_strips_reg;
  reg [COUNT_W-1:0] hold_negative_reg;

  always @(posedge clk) begin
    if (half_valid & ~second_half) begin
      hold_prong_reg    <= half_prong_pt;
      hold_strip_reg    <= half_strip_pt;
      hold_iso_reg      <= half_iso_pt;
      hold_prongs_reg   <= half_prongs;
      hold_strips_reg   <= half_strips;
      hold_negative_reg <= half_negative;
    end
  end

  // Step sums of both halves
  wire [SUM_W-1:0] pt_sum = ({1'b0, hold_prong_reg} + {1'b0, hold_strip_reg}) +
                            ({1'b0, half_prong_pt} + {1'b0, half_strip_pt});
  wire [SUM_W-1:0] iso_sum = {1'b0, hold_iso_reg} + {1'b0, half_iso_pt};
  wire [COUNT_W-1:0] prongs_sum = hold_prongs_reg + half_prongs;
  wire [COUNT_W-1:0] strips_sum = hold_strips_reg + half_strips;
  wire [COUNT_W-1:0] negative_sum = hold_negative_reg + half_negative;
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
  wire [TAG_W-1:0] step_tag = tag_reg[STEP_STAGE*TAG_W+:TAG_W];
  wire record_write = valid_reg[STEP_STAGE] & step_tag[TAG_W-1];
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
