`default_nettype none
`include "brm_defs.vh"

// Bound checks of the tau cone steps
module brm_tau_cone_chk #(
    parameter int N_CAND = 288,
    parameter int REGION_SIZE = 16,
    parameter int N_TAUS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic s_cone_start,
    input logic [`BRM_JET_FLAGS_W-1:0] s_cone_flags,
    input logic [N_CAND*`BRM_JET_CAND_PT_W-1:0] s_cone_pt,
    input logic [N_CAND*`BRM_PHI_W-1:0] s_cone_phi,
    input logic [N_CAND*`BRM_TYPE_W-1:0] s_cone_type,
    input logic [N_CAND-1:0] s_cone_free,
    input logic m_mask_valid,
    input logic m_mask_half,
    input logic [`BRM_TAU_STEP_W-1:0] m_mask_step,
    input logic [N_CAND/2-1:0] m_mask_prong,
    input logic [N_CAND/2-1:0] m_mask_strip,
    input logic [N_CAND/2-1:0] m_mask_iso,
    input logic m_step_found,
    input logic [`BRM_PHI_W-1:0] m_step_phi,
    input logic m_done,
    input logic [`BRM_JET_FLAGS_W-1:0] m_done_flags,
    input logic m_done_overflow,
    input logic busy,
    input logic seed_phase,
    input logic [$clog2(N_CAND)-1:0] seed_cand,
    input logic [N_CAND/REGION_SIZE*(`BRM_JET_CAND_PT_W+2*`BRM_ETA_W+$clog2(N_CAND))-1:0] head,
    input logic [`BRM_JET_CAND_PT_W-1:0] seed_min
);

  localparam int PT_W = `BRM_JET_CAND_PT_W;
  localparam int PHI_W = `BRM_PHI_W;
  localparam int TYPE_W = `BRM_TYPE_W;
  localparam int HALF = N_CAND / 2;
  localparam int N_REGIONS = N_CAND / REGION_SIZE;
  localparam int HEAD_W = PT_W + 2 * `BRM_ETA_W + $clog2(N_CAND);
  localparam int HEAD_PT_LSB = 2 * `BRM_ETA_W;
  localparam int STEP_CYCLES = `BRM_TAU_STEP_CYCLES;
  localparam int FIRST_MASK = 4;
  localparam int DONE_DELAY = 2 + STEP_CYCLES * N_TAUS;
  localparam int CYCLE_W = $clog2(DONE_DELAY + 2);
  localparam logic [CYCLE_W-1:0] DONE_CYCLE = CYCLE_W'(DONE_DELAY);

  default clocking cb @(posedge clk);
  endclocking

  // Event tracking
  logic [CYCLE_W-1:0] since_start_reg;
  logic tracking_reg;
  logic flagged_reg;
  logic [N_CAND-1:0] start_free_reg;
  logic [N_CAND-1:0] used_reg;

  wire [CYCLE_W-1:0] since_start = s_cone_start ? '0 : since_start_reg;
  wire in_event = s_cone_start | tracking_reg;
  wire [31:0] mask_offset = 32'(since_start) - FIRST_MASK;
  wire mask_cycle = in_event && (since_start >= FIRST_MASK) &&
                    (since_start < FIRST_MASK + STEP_CYCLES * N_TAUS) &&
                    ((mask_offset % STEP_CYCLES) < 2);
  wire [31:0] mask_step = mask_offset / STEP_CYCLES;
  wire mask_high = (mask_offset % STEP_CYCLES) == 1;

  wire [HALF-1:0] used_half = m_mask_half ? used_reg[N_CAND-1:HALF] : used_reg[HALF-1:0];
  wire [HALF-1:0] free_half = m_mask_half ? start_free_reg[N_CAND-1:HALF] & ~used_reg[N_CAND-1:HALF] :
                                            start_free_reg[HALF-1:0] & ~used_reg[HALF-1:0];
  wire [HALF-1:0] joined = m_mask_prong | m_mask_strip;
  wire any_mask = |{m_mask_prong, m_mask_strip, m_mask_iso};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start_reg <= '0;
      tracking_reg    <= 1'b0;
      used_reg        <= '0;
    end else begin
      if (in_event) begin
        since_start_reg <= since_start + 1'b1;
        tracking_reg    <= (since_start < DONE_CYCLE);
      end
      if (s_cone_start) begin
        used_reg       <= '0;
        flagged_reg    <= s_cone_flags[`BRM_FLAG_ERROR];
        start_free_reg <= s_cone_free;
      end else if (m_mask_valid && m_mask_half) begin
        used_reg[N_CAND-1:HALF] <= used_reg[N_CAND-1:HALF] | joined;
      end else if (m_mask_valid) begin
        used_reg[HALF-1:0] <= used_reg[HALF-1:0] | joined;
      end
    end
  end

  localparam logic [7:0] CHARGED = 8'b0000_0110;
  localparam logic [7:0] PHOTON = 8'b0010_0000;
  localparam logic [7:0] ISOLATING = 8'b0000_1110;

  // Type classes of the half that the masks name, and prongs whose raw phi
  // lies more than half a turn from the seed's. The loops run only in the
  // cycles that read them, to keep the testbenches fast.
  logic [HALF-1:0] charged_half;
  logic [HALF-1:0] photon_half;
  logic [HALF-1:0] isolating_half;
  logic prong_wrap;

  always_comb begin
    charged_half = '0;
    photon_half = '0;
    isolating_half = '0;
    prong_wrap = 1'b0;
    if (m_mask_valid) begin
      for (int c = 0; c < HALF; c++) begin
        logic [TYPE_W-1:0] kind;
        logic [PHI_W-1:0] phi;
        logic signed [PHI_W:0] diff;
        kind = s_cone_type[(c+(m_mask_half?HALF : 0))*TYPE_W+:TYPE_W];
        phi = s_cone_phi[(c+(m_mask_half?HALF : 0))*PHI_W+:PHI_W];
        charged_half[c] = CHARGED[kind];
        photon_half[c] = PHOTON[kind];
        isolating_half[c] = ISOLATING[kind];
        diff = $signed({phi[PHI_W-1], phi}) - $signed({m_step_phi[PHI_W-1], m_step_phi});
        if (m_mask_prong[c] && ((diff > `BRM_PHI_HALF) || (diff < -`BRM_PHI_HALF)))
          prong_wrap = 1'b1;
      end
    end
  end

  // Seed ties between regions
  logic seed_tie;

  always_comb begin
    logic [PT_W-1:0] best;
    int count;
    best = '0;
    count = 0;
    seed_tie = 1'b0;
    if (seed_phase) begin
      for (int r = 0; r < N_REGIONS; r++) begin
        if (head[r*HEAD_W+HEAD_PT_LSB+:PT_W] > best) best = head[r*HEAD_W+HEAD_PT_LSB+:PT_W];
      end
      for (int r = 0; r < N_REGIONS; r++) begin
        if (head[r*HEAD_W+HEAD_PT_LSB+:PT_W] == best) count++;
      end
      seed_tie = (best >= seed_min) && (count > 1);
    end
  end

  // Free candidates of the start cycle
  logic free_has_pt;

  always_comb begin
    free_has_pt = 1'b1;
    if (s_cone_start) begin
      for (int c = 0; c < N_CAND; c++) begin
        if (s_cone_free[c] && (s_cone_pt[c*PT_W+:PT_W] == '0)) free_has_pt = 1'b0;
      end
    end
  end

  wire seed_high = int'(seed_cand) >= HALF;
  wire [31:0] seed_lane = seed_high ? 32'(seed_cand) - HALF : 32'(seed_cand);

  // Input contract
  a_start_spacing :
  assert property (disable iff (!rst_n) s_cone_start |-> !tracking_reg);

  a_free_has_pt :
  assert property (disable iff (!rst_n) s_cone_start |-> free_has_pt);

  // Mask schedule
  a_mask_schedule :
  assert property (disable iff (!rst_n) m_mask_valid == mask_cycle);

  a_mask_half :
  assert property (disable iff (!rst_n) m_mask_valid |-> m_mask_half == mask_high);

  a_mask_step :
  assert property (disable iff (!rst_n) m_mask_valid |->
                   (int'(m_mask_step) < N_TAUS) && (32'(m_mask_step) == mask_step));

  // The masks are data registers, so in the first cycle after a reset they
  // can still hold the tests of the cycle before it. The sum unit reads them
  // only with m_mask_valid.
  a_mask_only_valid :
  assert property (disable iff (!rst_n) (!m_mask_valid && $past(rst_n)) |-> !any_mask);

  // Masks
  a_join_once :
  assert property (disable iff (!rst_n) m_mask_valid |-> (joined & used_half) == '0);

  a_prong_free_charged :
  assert property (disable iff (!rst_n) m_mask_valid |->
                   (m_mask_prong & ~(free_half & charged_half)) == '0);

  a_strip_free_photon :
  assert property (disable iff (!rst_n) m_mask_valid |->
                   (m_mask_strip & ~(free_half & photon_half)) == '0);

  a_iso_type :
  assert property (disable iff (!rst_n) m_mask_valid |->
                   (m_mask_iso & ~(isolating_half & ~m_mask_prong)) == '0);

  a_seed_is_prong :
  assert property (disable iff (!rst_n) (m_mask_valid && m_step_found && (m_mask_half == seed_high))
                   |-> m_mask_prong[seed_lane]);

  a_no_seed_no_mask :
  assert property (disable iff (!rst_n) (m_mask_valid && !m_step_found) |-> !any_mask);

  a_flagged_no_seed :
  assert property (disable iff (!rst_n) (m_mask_valid && flagged_reg) |-> !m_step_found && !any_mask);

  // Steps
  a_step_ends :
  assert property (disable iff (!rst_n) (m_mask_valid && !m_mask_half && (int'(m_mask_step) < N_TAUS - 1))
                   |-> ##STEP_CYCLES (m_mask_valid && !m_mask_half &&
                                      (m_mask_step == $past(
      m_mask_step, STEP_CYCLES
  ) + 1'b1)));

  a_seed_in_time :
  assert property (disable iff (!rst_n) (m_mask_valid && m_mask_half) |-> ##2 seed_phase);

  a_seed_stays_lost :
  assert property (disable iff (!rst_n) (m_mask_valid && !m_mask_half && !m_step_found) |->
                   ##STEP_CYCLES !m_step_found);

  a_steps_end :
  assert property (disable iff (!rst_n) busy |-> (in_event && since_start < DONE_CYCLE));

  // End of event
  a_done_time :
  assert property (disable iff (!rst_n) m_done == (in_event && since_start == DONE_CYCLE));

  a_done_after_start :
  assert property (disable iff (!rst_n) s_cone_start |-> ##DONE_DELAY m_done);

  a_overflow_not_flagged :
  assert property (disable iff (!rst_n) (m_done && m_done_flags[`BRM_FLAG_ERROR]) |->
                   !m_done_overflow);

  a_overflow_full :
  assert property (disable iff (!rst_n) (m_done && m_done_overflow) |-> m_step_found);

  // Cover points
  c_tau_cone_seed_tie :
  cover property (disable iff (!rst_n) seed_phase && !flagged_reg && seed_tie);

  c_tau_cone_step_without_seed :
  cover property (disable iff (!rst_n) m_mask_valid && !m_step_found && !flagged_reg);

  c_tau_cone_overflow :
  cover property (disable iff (!rst_n) m_done && m_done_overflow);

  c_tau_cone_prong_wrap :
  cover property (disable iff (!rst_n) m_mask_valid && prong_wrap);

  c_tau_cone_strip_photon :
  cover property (disable iff (!rst_n) m_mask_valid && (m_mask_strip != '0));

  c_tau_cone_iso_used :
  cover property (disable iff (!rst_n) m_mask_valid && ((m_mask_iso & used_half) != '0));

endmodule

bind brm_tau_cone brm_tau_cone_chk #(
    .N_CAND(N_CAND),
    .REGION_SIZE(REGION_SIZE),
    .N_TAUS(N_TAUS)
) u_tau_cone_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_cone_start(s_cone_start),
    .s_cone_flags(s_cone_flags),
    .s_cone_pt(s_cone_pt),
    .s_cone_phi(s_cone_phi),
    .s_cone_type(s_cone_type),
    .s_cone_free(s_cone_free),
    .m_mask_valid(m_mask_valid),
    .m_mask_half(m_mask_half),
    .m_mask_step(m_mask_step),
    .m_mask_prong(m_mask_prong),
    .m_mask_strip(m_mask_strip),
    .m_mask_iso(m_mask_iso),
    .m_step_found(m_step_found),
    .m_step_phi(m_step_phi),
    .m_done(m_done),
    .m_done_flags(m_done_flags),
    .m_done_overflow(m_done_overflow),
    .busy(busy_reg),
    .seed_phase(seed_phase),
    .seed_cand(seed_cand_reg),
    .head(head_reg),
    .seed_min(seed_min_reg)
);
`default_nettype wire
