`default_nettype none
// Jet cone proof harness
`include "brm_defs.vh"

module brm_jet_cone_formal #(
    parameter int N_CAND      = 12,
    parameter int REGION_SIZE = 4,
    parameter int N_JETS      = 4,
    parameter bit STEPS       = 1'b1,
    parameter bit CONE        = 1'b1,
    parameter int WATCH       = -1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 start,
    input logic [                `BRM_ID_W-1:0] id,
    input logic [         `BRM_JET_FLAGS_W-1:0] flags,
    input logic [           `BRM_JET_CFG_W-1:0] cfg,
    input logic [N_CAND*`BRM_JET_CAND_PT_W-1:0] pt,
    input logic [        N_CAND*`BRM_ETA_W-1:0] eta,
    input logic [        N_CAND*`BRM_PHI_W-1:0] phi,
    input logic [                   N_CAND-1:0] free,
    input logic [           $clog2(N_CAND)-1:0] watch
);

  localparam int PtW = `BRM_JET_CAND_PT_W;
  localparam int AngleW = `BRM_ETA_W;
  localparam int FlagsW = `BRM_JET_FLAGS_W;
  localparam int CfgW = `BRM_JET_CFG_W;
  localparam int IndexW = `BRM_JET_INDEX_W;
  localparam int CandW = $clog2(N_CAND);
  localparam int JetW = $clog2(N_JETS);
  localparam int NumRegions = N_CAND / REGION_SIZE;
  localparam int HeadW = PtW + 2 * AngleW + CandW;
  localparam int HeadPtLsb = 2 * AngleW;
  localparam int SeedDelay = 2 + 3 * N_JETS;
  localparam int AgeW = $clog2(SeedDelay + 2);
  localparam logic [AgeW-1:0] AgeSeed = AgeW'(SeedDelay);
  localparam logic [AgeW-1:0] AgeIdle = AgeW'(SeedDelay + 1);
  localparam logic [1:0] PhaseSeed = 2'd0;
  localparam logic [1:0] PhaseJoin = 2'd2;

  // Bank as the capture holds it
  logic [   N_CAND*PtW-1:0] pt_hold;
  logic [N_CAND*AngleW-1:0] eta_hold;
  logic [N_CAND*AngleW-1:0] phi_hold;
  logic [       N_CAND-1:0] free_hold;
  logic [       FlagsW-1:0] flags_hold;
  logic [         CfgW-1:0] cfg_hold;

  logic [   N_CAND*PtW-1:0] s_cone_pt;
  logic [N_CAND*AngleW-1:0] s_cone_eta;
  logic [N_CAND*AngleW-1:0] s_cone_phi;
  logic [       N_CAND-1:0] s_cone_free;
  logic [       FlagsW-1:0] s_cone_flags;
  logic [         CfgW-1:0] s_cone_cfg;

  assign s_cone_pt    = start ? pt : pt_hold;
  assign s_cone_eta   = start ? eta : eta_hold;
  assign s_cone_phi   = start ? phi : phi_hold;
  assign s_cone_free  = start ? free : free_hold;
  assign s_cone_flags = start ? flags : flags_hold;
  assign s_cone_cfg   = start ? cfg : cfg_hold;

  logic                     m_join_valid;
  logic [       N_CAND-1:0] m_join;
  logic [       IndexW-1:0] m_join_index;
  logic                     m_seed_valid;
  logic [       N_JETS-1:0] m_seed_found;
  logic [N_JETS*AngleW-1:0] m_seed_eta;
  logic [N_JETS*AngleW-1:0] m_seed_phi;
  logic [    `BRM_ID_W-1:0] m_seed_id;
  logic [       FlagsW-1:0] m_seed_flags;
  logic                     m_seed_overflow;

  brm_jet_cone #(
      .N_CAND     (N_CAND),
      .REGION_SIZE(REGION_SIZE),
      .N_JETS     (N_JETS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cone_start   (start),
      .s_cone_id      (id),
      .s_cone_flags   (s_cone_flags),
      .s_cone_cfg     (s_cone_cfg),
      .s_cone_pt      (s_cone_pt),
      .s_cone_eta     (s_cone_eta),
      .s_cone_phi     (s_cone_phi),
      .s_cone_free    (s_cone_free),
      .m_join_valid   (m_join_valid),
      .m_join         (m_join),
      .m_join_index   (m_join_index),
      .m_seed_valid   (m_seed_valid),
      .m_seed_found   (m_seed_found),
      .m_seed_eta     (m_seed_eta),
      .m_seed_phi     (m_seed_phi),
      .m_seed_id      (m_seed_id),
      .m_seed_flags   (m_seed_flags),
      .m_seed_overflow(m_seed_overflow)
  );

  // The bank is frozen in the cone steps except for the free bits, which the
  // joins clear in the cycle after they are sent
  always_ff @(posedge clk) begin
    pt_hold    <= s_cone_pt;
    eta_hold   <= s_cone_eta;
    phi_hold   <= s_cone_phi;
    flags_hold <= s_cone_flags;
    cfg_hold   <= s_cone_cfg;
    free_hold  <= s_cone_free & ~(m_join_valid ? m_join : '0);
  end

  // Cone test of the watched candidate against the seed of the step, apart
  // from the RTL arithmetic
  logic signed [12:0] watch_deta;
  logic signed [12:0] watch_dphi;
  logic               watch_near;
  logic        [ 7:0] watch_eta_mag;
  logic        [ 7:0] watch_phi_mag;
  logic        [17:0] watch_eta_square;
  logic        [17:0] watch_phi_square;
  logic               watch_inside;

  always_comb begin
    watch_deta = 13'(signed'(eta_hold[watch*AngleW+:AngleW])) - 13'(signed'(dut.seed_eta_reg));
    watch_dphi = 13'(signed'(phi_hold[watch*AngleW+:AngleW])) - 13'(signed'(dut.seed_phi_reg));
    if (watch_dphi > 13'sd719) watch_dphi = watch_dphi - 13'sd1440;
    else if (watch_dphi < -13'sd720) watch_dphi = watch_dphi + 13'sd1440;
    watch_near = watch_deta >= -13'sd255 && watch_deta <= 13'sd255 &&
        watch_dphi >= -13'sd255 && watch_dphi <= 13'sd255;
    watch_eta_mag = 8'(watch_deta < 0 ? -watch_deta : watch_deta);
    watch_phi_mag = 8'(watch_dphi < 0 ? -watch_dphi : watch_dphi);
    watch_eta_square = 18'(watch_eta_mag * watch_eta_mag);
    watch_phi_square = 18'(watch_phi_mag * watch_phi_mag);
    watch_inside = watch_near &&
        19'(watch_eta_square) + 19'(watch_phi_square) <= 19'(cfg_hold[`BRM_JET_CFG_CONE]);
  end

  // Event age, joins so far and the jet of the watched candidate
  logic              started = 1'b0;
  logic              event_reg;
  logic [  AgeW-1:0] age_reg;
  logic [N_CAND-1:0] joined_reg;
  logic [  JetW-1:0] watch_jet_reg;
  logic [AngleW-1:0] watch_seed_eta_reg;
  logic [AngleW-1:0] watch_seed_phi_reg;
  logic              watch_inside_reg;
  logic [ CandW-1:0] watch_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch;
    if (!rst_n) begin
      event_reg <= 1'b0;
      age_reg   <= AgeIdle;
    end else if (start) begin
      event_reg <= 1'b1;
      age_reg   <= AgeW'(1);
    end else if (age_reg != AgeIdle) begin
      age_reg <= age_reg + 1'b1;
    end

    if (start) joined_reg <= '0;
    else if (m_join_valid) joined_reg <= joined_reg | m_join;
    if (m_join_valid && m_join[watch]) begin
      watch_jet_reg      <= JetW'(m_join_index);
      watch_seed_eta_reg <= dut.seed_eta_reg;
      watch_seed_phi_reg <= dut.seed_phi_reg;
      watch_inside_reg   <= watch_inside;
    end
  end

  // Lane registers and squares of the RTL, for the lemmas
  logic [N_CAND-1:0] lane_outside;
  logic [N_CAND*8-1:0] lane_eta_mag;
  logic [N_CAND*8-1:0] lane_phi_mag;
  logic [N_CAND*18-1:0] lane_eta_square;
  logic [N_CAND*18-1:0] lane_phi_square;

  for (genvar c = 0; c < N_CAND; c++) begin : g_lane
    assign lane_outside[c] = dut.g_lane[c].outside_reg;
    assign lane_eta_mag[c*8+:8] = dut.g_lane[c].eta_mag_reg;
    assign lane_phi_mag[c*8+:8] = dut.g_lane[c].phi_mag_reg;
    assign lane_eta_square[c*18+:18] = dut.g_lane[c].eta_square;
    assign lane_phi_square[c*18+:18] = dut.g_lane[c].phi_square;
  end

  // Event values
  logic [           PtW-1:0] seed_min;
  logic [              15:0] cone;
  logic                      flagged;
  logic                      left_over;
  logic [               2:0] step;
  logic [          JetW-1:0] step_jet;
  logic [          AgeW+1:0] age_of_step;
  logic [NumRegions*PtW-1:0] head_pt;
  logic [NumRegions*PtW-1:0] first_free_pt;

  always_comb begin
    seed_min = cfg_hold[`BRM_JET_CFG_SEED] == '0 ? PtW'(1) : cfg_hold[`BRM_JET_CFG_SEED];
    cone = cfg_hold[`BRM_JET_CFG_CONE];
    flagged = flags_hold[`BRM_FLAG_ERROR];
    left_over = 1'b0;
    for (int c = 0; c < N_CAND; c++) begin
      if (free_hold[c] && pt_hold[c*PtW+:PtW] >= seed_min) left_over = 1'b1;
    end
    for (int r = 0; r < NumRegions; r++) begin
      head_pt[r*PtW+:PtW] = dut.head_reg[r*HeadW+HeadPtLsb+:PtW];
      first_free_pt[r*PtW+:PtW] = '0;
      for (int i = REGION_SIZE - 1; i >= 0; i--) begin
        if (free_hold[r*REGION_SIZE+i])
          first_free_pt[r*PtW+:PtW] = pt_hold[(r*REGION_SIZE+i)*PtW+:PtW];
      end
    end
    step = 3'(dut.step_reg);
    step_jet = JetW'(dut.step_reg);
    age_of_step = (AgeW + 2)'(1) + (AgeW + 2)'(3 * dut.step_reg) + (AgeW + 2)'(dut.phase_reg);
  end

  wire seed_time = event_reg && age_reg == AgeSeed;
  wire in_steps = event_reg && age_reg <= AgeSeed;
  wire join_phase = dut.busy_reg && dut.phase_reg == PhaseJoin;

  // Environment
  // Starts are spaced as the lane spaces its events, and every region is in
  // descending pT with no free candidate of pT 0, as the sorter and the
  // capture leave it.
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (watch == watch_q);
    assume (int'(watch) < N_CAND);
    if (WATCH >= 0) assume (int'(watch) == WATCH);
    if (!rst_n) assume (!start);
    if (start) assume (!event_reg || age_reg >= AgeSeed);
    for (int c = 0; c < N_CAND; c++) begin
      if (s_cone_free[c]) assume (s_cone_pt[c*PtW+:PtW] != '0);
      if (c % REGION_SIZE != REGION_SIZE - 1)
        assume (s_cone_pt[c*PtW+:PtW] >= s_cone_pt[(c+1)*PtW+:PtW]);
    end
  end

  // Properties
  always_comb begin
    if (started) begin
      join_once : assert (!(event_reg && m_join_valid) || (m_join & joined_reg) == '0);

      seed_on_time : assert (m_seed_valid == seed_time);
      steps_end : assert (dut.busy_reg == (event_reg && age_reg < AgeSeed));
    end
    if (started && STEPS) begin
      overflow_left : assert (!(seed_time && left_over && !flagged) || m_seed_overflow);
      overflow_only_left : assert (!(seed_time && m_seed_overflow) || left_over);
      overflow_flagged : assert (!(seed_time && flagged) || !m_seed_overflow);
    end
    if (started && CONE) begin
      join_in_cone :
      assert (!(seed_time && joined_reg[watch]) ||
              (watch_inside_reg && m_seed_found[watch_jet_reg] &&
               m_seed_eta[watch_jet_reg*AngleW+:AngleW] == watch_seed_eta_reg &&
               m_seed_phi[watch_jet_reg*AngleW+:AngleW] == watch_seed_phi_reg));
    end
  end

  // Lemmas for the induction
  always_comb begin
    if (started) begin
      step_age :
      assert (!dut.busy_reg || (dut.phase_reg != 2'd3 && age_of_step == (AgeW + 2)'(age_reg)));
      join_enable :
      assert (dut.join_enable_reg == (dut.busy_reg && dut.phase_reg == PhaseJoin && dut.found_reg));
      context_held :
      assert (!event_reg || (dut.flags_reg == flags_hold && dut.seed_min_reg == seed_min &&
                             dut.cone_bound_reg == {2'b11, ~cone}));
      head_first_free : assert (!(STEPS && event_reg) || head_pt == first_free_pt);
      free_not_joined : assert (!event_reg || (free_hold & joined_reg) == '0);
      seed_in_table :
      assert (!(dut.busy_reg && dut.phase_reg != PhaseSeed && dut.found_reg) ||
              (step < 3'(N_JETS) && dut.table_found_reg[step_jet] &&
               dut.table_eta_reg[step_jet*AngleW+:AngleW] == dut.seed_eta_reg &&
               dut.table_phi_reg[step_jet*AngleW+:AngleW] == dut.seed_phi_reg));
    end
    if (started && CONE) begin
      lane_clip : assert (!join_phase || lane_outside[watch] == !watch_near);
      lane_magnitude :
      assert (!(join_phase && watch_near) || (lane_eta_mag[watch*8+:8] == watch_eta_mag &&
                                             lane_phi_mag[watch*8+:8] == watch_phi_mag));
      lane_square :
      assert (!(join_phase && watch_near) ||
              (lane_eta_square[watch*18+:18] == watch_eta_square &&
               lane_phi_square[watch*18+:18] == watch_phi_square));
      join_inside : assert (!(m_join_valid && m_join[watch]) || watch_inside);
      watch_before_step :
      assert (!(event_reg && joined_reg[watch] && dut.busy_reg) || 3'(watch_jet_reg) < step);
      watch_table :
      assert (!(in_steps && joined_reg[watch]) ||
              (watch_inside_reg && dut.table_found_reg[watch_jet_reg] &&
               dut.table_eta_reg[watch_jet_reg*AngleW+:AngleW] == watch_seed_eta_reg &&
               dut.table_phi_reg[watch_jet_reg*AngleW+:AngleW] == watch_seed_phi_reg));
      table_out :
      assert (!seed_time || (dut.out_found_reg == dut.table_found_reg &&
                             dut.out_eta_reg == dut.table_eta_reg &&
                             dut.out_phi_reg == dut.table_phi_reg));
    end
  end

endmodule
`default_nettype wire
