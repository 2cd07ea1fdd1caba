`include "brm_defs.vh"

// Jet words of one event. At s_sum_valid we take our own copy of the sums,
// because the sum unit starts on the next event before the last jet is sent.
// Jets then go one per cycle through the reciprocal of P, the two axis offset
// products, the eta clamp and the phi wrap, and leave as 16 beats at a fixed
// cycle after s_sum_valid.
module brm_jet_out #(
    parameter N_JETS = 16
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                s_sum_valid,
    input  wire [N_JETS*`BRM_JET_PT_SUM_W-1:0] s_sum_pt,
    input  wire [   N_JETS*`BRM_JET_MOM_W-1:0] s_sum_eta,
    input  wire [   N_JETS*`BRM_JET_MOM_W-1:0] s_sum_phi,
    input  wire [ N_JETS*`BRM_JET_COUNT_W-1:0] s_sum_count,
    input  wire [                  N_JETS-1:0] s_sum_found,
    input  wire [       N_JETS*`BRM_ETA_W-1:0] s_sum_seed_eta,
    input  wire [       N_JETS*`BRM_PHI_W-1:0] s_sum_seed_phi,
    input  wire [               `BRM_ID_W-1:0] s_sum_id,
    input  wire [        `BRM_JET_FLAGS_W-1:0] s_sum_flags,
    input  wire                                s_sum_overflow,
    output wire [             `BRM_DATA_W-1:0] m_axis_jet_tdata,
    output wire                                m_axis_jet_tvalid,
    output wire                                m_axis_jet_tlast,
    output wire [            `BRM_TUSER_W-1:0] m_axis_jet_tuser,
    output wire                                ev_jet_overflow
);

  localparam ETA_W = `BRM_ETA_W;
  localparam PHI_W = `BRM_PHI_W;
  localparam ID_W = `BRM_ID_W;
  localparam FLAGS_W = `BRM_JET_FLAGS_W;
  localparam DATA_W = `BRM_DATA_W;
  localparam USER_W = `BRM_TUSER_W;
  localparam INDEX_W = `BRM_JET_INDEX_W;
  localparam SUM_W = `BRM_JET_PT_SUM_W;
  localparam MOM_W = `BRM_JET_MOM_W;
  localparam COUNT_W = `BRM_JET_COUNT_W;
  localparam PT_W = `BRM_JET_PT_W;
  localparam PT_SHIFT = `BRM_JET_PT_SHIFT;
  localparam RECIP_BITS = `BRM_JET_RECIP_BITS;
  localparam RECIP_W = `BRM_JET_RECIP_W;
  localparam LEAD_W = 5;
  localparam STEP_W = INDEX_W + 1;
  localparam START = 6;
  localparam [STEP_W-1:0] STEP_FIRST = (1 << STEP_W) - START;
  localparam integer LAST = N_JETS - 1;
  localparam [INDEX_W-1:0] LAST_JET = LAST[INDEX_W-1:0];
  localparam RECIP_LOW_W = RECIP_BITS;
  localparam RECIP_HIGH_W = RECIP_W - RECIP_LOW_W;
  localparam HIGH_W = MOM_W + RECIP_HIGH_W;
  localparam LOW_W = MOM_W + RECIP_LOW_W;
  localparam PROD_W = MOM_W + RECIP_W;
  localparam WINDOW_W = 11;
  localparam PAD_W = 64;
  localparam OFFSET_W = WINDOW_W - 1;
  localparam AXIS_W = ETA_W + 1;
  localparam [5:0] WINDOW_BASE = RECIP_W - 1;
  localparam signed [AXIS_W-1:0] PHI_LOW = -720;
  localparam signed [AXIS_W-1:0] PHI_HIGH = 719;
  localparam [PHI_W-1:0] PHI_TURN = 1440;

  `include "brm_jet_recip.vh"

  // Own copy of the event
  reg [N_JETS*SUM_W-1:0] copy_pt_reg;
  reg [N_JETS*MOM_W-1:0] copy_eta_reg;
  reg [N_JETS*MOM_W-1:0] copy_phi_reg;
  reg [N_JETS*COUNT_W-1:0] copy_count_reg;
  reg [N_JETS-1:0] copy_found_reg;
  reg [N_JETS*ETA_W-1:0] copy_seed_eta_reg;
  reg [N_JETS*PHI_W-1:0] copy_seed_phi_reg;
  reg [ID_W-1:0] id_reg;
  reg [FLAGS_W-1:0] flags_reg;
  reg overflow_reg;

  always @(posedge clk) begin
    if (s_sum_valid) begin
      copy_pt_reg       <= s_sum_pt;
      copy_eta_reg      <= s_sum_eta;
      copy_phi_reg      <= s_sum_phi;
      copy_count_reg    <= s_sum_count;
      copy_found_reg    <= s_sum_found;
      copy_seed_eta_reg <= s_sum_seed_eta;
      copy_seed_phi_reg <= s_sum_seed_phi;
      id_reg            <= s_sum_id;
      flags_reg         <= s_sum_flags;
      overflow_reg      <= s_sum_overflow;
    end
  end

  // Issue counter. The step counts up from -START, and jet k issues at step k,
  // which puts beat k at s_sum_valid + 16 + k after the nine stages below.
  reg busy_reg;
  reg [STEP_W-1:0] step_reg;

  wire issue = busy_reg & ~step_reg[STEP_W-1];
  wire [INDEX_W-1:0] jet = step_reg[INDEX_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else if (s_sum_valid) begin
      busy_reg <= 1'b1;
      step_reg <= STEP_FIRST;
    end else if (busy_reg) begin
      busy_reg <= ~(issue & (jet == LAST_JET));
      step_reg <= step_reg + 1'b1;
    end
  end

  // Stage valid, first and last flags
  localparam STAGES = 9;
  reg [STAGES-1:0] valid_reg;
  reg [STAGES-1:0] first_reg;
  reg [STAGES-1:0] last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
      first_reg <= {STAGES{1'b0}};
      last_reg  <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], issue};
      first_reg <= {first_reg[STAGES-2:0], issue & (jet == {INDEX_W{1'b0}})};
      last_reg  <= {last_reg[STAGES-2:0], issue & (jet == LAST_JET)};
    end
  end

  // Jet select
  reg [SUM_W-1:0] sel_pt_reg;
  reg signed [MOM_W-1:0] sel_eta_reg;
  reg signed [MOM_W-1:0] sel_phi_reg;
  reg [COUNT_W-1:0] sel_count_reg;
  reg sel_found_reg;
  reg [ETA_W-1:0] sel_seed_eta_reg;
  reg [PHI_W-1:0] sel_seed_phi_reg;

  wire signed [31:0] slot = $signed({{(32 - INDEX_W) {1'b0}}, jet});

  always @(posedge clk) begin
    sel_pt_reg       <= copy_pt_reg[slot*SUM_W+:SUM_W];
    sel_eta_reg      <= $signed(copy_eta_reg[slot*MOM_W+:MOM_W]);
    sel_phi_reg      <= $signed(copy_phi_reg[slot*MOM_W+:MOM_W]);
    sel_count_reg    <= copy_count_reg[slot*COUNT_W+:COUNT_W];
    sel_found_reg    <= copy_found_reg[jet];
    sel_seed_eta_reg <= copy_seed_eta_reg[slot*ETA_W+:ETA_W];
    sel_seed_phi_reg <= copy_seed_phi_reg[slot*PHI_W+:PHI_W];
  end

  // Leading one of P and the pT clamp
  reg [LEAD_W-1:0] lead;
  integer bit_index;

  always @(*) begin
    lead = {LEAD_W{1'b0}};
    for (bit_index = 1; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (sel_pt_reg[bit_index]) begin
        lead = bit_index[LEAD_W-1:0];
      end
    end
  end

  wire pt_clamp = |sel_pt_reg[SUM_W-1:PT_SHIFT+PT_W];
  wire [PT_W-1:0] pt_field = pt_clamp ? {PT_W{1'b1}} : sel_pt_reg[PT_SHIFT+PT_W-1:PT_SHIFT];

  reg [SUM_W-2:0] lead_pt_reg;
  reg [LEAD_W-1:0] lead_reg;
  reg signed [MOM_W-1:0] lead_eta_reg;
  reg signed [MOM_W-1:0] lead_phi_reg;

  always @(posedge clk) begin
    lead_pt_reg  <= sel_pt_reg[SUM_W-2:0];
    lead_reg     <= lead;
    lead_eta_reg <= sel_eta_reg;
    lead_phi_reg <= sel_phi_reg;
  end

  // Mantissa below the leading one, zero-filled
  wire [SUM_W+RECIP_BITS-2:0] pt_padded = {lead_pt_reg, {RECIP_BITS{1'b0}}};

  reg [RECIP_BITS-1:0] mantissa_reg;
  reg [LEAD_W-1:0] mantissa_lead_reg;
  reg signed [MOM_W-1:0] mantissa_eta_reg;
  reg signed [MOM_W-1:0] mantissa_phi_reg;

  always @(posedge clk) begin
    mantissa_reg      <= pt_padded[{1'b0, lead_reg}+:RECIP_BITS];
    mantissa_lead_reg <= lead_reg;
    mantissa_eta_reg  <= lead_eta_reg;
    mantissa_phi_reg  <= lead_phi_reg;
  end

  // Reciprocal table
  reg [RECIP_W-1:0] recip_reg;
  reg [LEAD_W-1:0] recip_lead_reg;
  reg signed [MOM_W-1:0] recip_eta_reg;
  reg signed [MOM_W-1:0] recip_phi_reg;

  always @(posedge clk) begin
    recip_reg      <= brm_jet_recip(mantissa_reg);
    recip_lead_reg <= mantissa_lead_reg;
    recip_eta_reg  <= mantissa_eta_reg;
    recip_phi_reg  <= mantissa_phi_reg;
  end

  // The 38 x 19 products are split at bit 9 of the reciprocal and the two
  // halves added in the next stage to keep each multiply inside one cycle.
  wire signed [HIGH_W-1:0] recip_high = $signed({{MOM_W{1'b0}}, recip_reg[RECIP_W-1:RECIP_LOW_W]});
  wire signed [LOW_W-1:0] recip_low = $signed({{MOM_W{1'b0}}, recip_reg[RECIP_LOW_W-1:0]});
  wire signed [HIGH_W-1:0] eta_high_wide = $signed(
      {{RECIP_HIGH_W{recip_eta_reg[MOM_W-1]}}, recip_eta_reg}
  );
  wire signed [HIGH_W-1:0] phi_high_wide = $signed(
      {{RECIP_HIGH_W{recip_phi_reg[MOM_W-1]}}, recip_phi_reg}
  );
  wire signed [LOW_W-1:0] eta_low_wide = $signed(
      {{RECIP_LOW_W{recip_eta_reg[MOM_W-1]}}, recip_eta_reg}
  );
  wire signed [LOW_W-1:0] phi_low_wide = $signed(
      {{RECIP_LOW_W{recip_phi_reg[MOM_W-1]}}, recip_phi_reg}
  );

  reg signed [HIGH_W-1:0] eta_high_reg;
  reg signed [LOW_W-1:0] eta_low_reg;
  reg signed [HIGH_W-1:0] phi_high_reg;
  reg signed [LOW_W-1:0] phi_low_reg;
  reg [LEAD_W-1:0] half_lead_reg;

  always @(posedge clk) begin
    eta_high_reg  <= eta_high_wide * recip_high;
    eta_low_reg   <= eta_low_wide * recip_low;
    phi_high_reg  <= phi_high_wide * recip_high;
    phi_low_reg   <= phi_low_wide * recip_low;
    half_lead_reg <= recip_lead_reg;
  end

  reg signed [PROD_W-1:0] eta_product_reg;
  reg signed [PROD_W-1:0] phi_product_reg;
  reg [LEAD_W-1:0] product_lead_reg;

  always @(posedge clk) begin
    eta_product_reg  <= $signed({eta_high_reg, {RECIP_LOW_W{1'b0}}} +
                                {{RECIP_HIGH_W{eta_low_reg[LOW_W-1]}}, eta_low_reg});
    phi_product_reg  <= $signed({phi_high_reg, {RECIP_LOW_W{1'b0}}} +
                                {{RECIP_HIGH_W{phi_low_reg[LOW_W-1]}}, phi_low_reg});
    product_lead_reg <= half_lead_reg;
  end

  // Offsets. The product shifted right by 18 + e keeps one bit below the
  // result, and adding that bit after the last shift rounds as the sum with
  // 2^(18 + e) does.
  wire [5:0] window_shift = {1'b0, product_lead_reg} + WINDOW_BASE;
  wire [PAD_W-1:0] eta_padded = {{(PAD_W - PROD_W) {eta_product_reg[PROD_W-1]}}, eta_product_reg};
  wire [PAD_W-1:0] phi_padded = {{(PAD_W - PROD_W) {phi_product_reg[PROD_W-1]}}, phi_product_reg};
  wire [WINDOW_W-1:0] eta_window = eta_padded[window_shift+:WINDOW_W];
  wire [WINDOW_W-1:0] phi_window = phi_padded[window_shift+:WINDOW_W];

  reg [OFFSET_W-1:0] eta_offset_reg;
  reg [OFFSET_W-1:0] phi_offset_reg;

  always @(posedge clk) begin
    eta_offset_reg <= eta_window[WINDOW_W-1:1] + {{(OFFSET_W - 1) {1'b0}}, eta_window[0]};
    phi_offset_reg <= phi_window[WINDOW_W-1:1] + {{(OFFSET_W - 1) {1'b0}}, phi_window[0]};
  end

  // Fields that wait for the axis
  localparam WAIT = 6;
  reg [WAIT*PT_W-1:0] wait_pt_reg;
  reg [WAIT-1:0] wait_clamp_reg;
  reg [WAIT*COUNT_W-1:0] wait_count_reg;
  reg [WAIT-1:0] wait_found_reg;
  reg [WAIT*ETA_W-1:0] wait_seed_eta_reg;
  reg [WAIT*PHI_W-1:0] wait_seed_phi_reg;

  always @(posedge clk) begin
    wait_pt_reg       <= {wait_pt_reg[(WAIT-1)*PT_W-1:0], pt_field};
    wait_clamp_reg    <= {wait_clamp_reg[WAIT-2:0], pt_clamp};
    wait_count_reg    <= {wait_count_reg[(WAIT-1)*COUNT_W-1:0], sel_count_reg};
    wait_found_reg    <= {wait_found_reg[WAIT-2:0], sel_found_reg};
    wait_seed_eta_reg <= {wait_seed_eta_reg[(WAIT-1)*ETA_W-1:0], sel_seed_eta_reg};
    wait_seed_phi_reg <= {wait_seed_phi_reg[(WAIT-1)*PHI_W-1:0], sel_seed_phi_reg};
  end

  wire [PT_W-1:0] late_pt = wait_pt_reg[(WAIT-1)*PT_W+:PT_W];
  wire late_clamp = wait_clamp_reg[WAIT-1];
  wire [COUNT_W-1:0] late_count = wait_count_reg[(WAIT-1)*COUNT_W+:COUNT_W];
  wire late_found = wait_found_reg[WAIT-1];
  wire [ETA_W-1:0] late_seed_eta = wait_seed_eta_reg[(WAIT-1)*ETA_W+:ETA_W];
  wire [PHI_W-1:0] late_seed_phi = wait_seed_phi_reg[(WAIT-1)*PHI_W+:PHI_W];

  // Axis eta clamp and phi wrap
  wire [AXIS_W-1:0] eta_sum = {late_seed_eta[ETA_W-1], late_seed_eta} +
                              {{(AXIS_W - OFFSET_W) {eta_offset_reg[OFFSET_W-1]}}, eta_offset_reg};
  wire signed [AXIS_W-1:0] phi_sum = $signed(
      {late_seed_phi[PHI_W-1], late_seed_phi} +
                                             {{(AXIS_W - OFFSET_W) {phi_offset_reg[OFFSET_W-1]}},
                                              phi_offset_reg}
  );
  wire eta_clamp = eta_sum[AXIS_W-1] ^ eta_sum[AXIS_W-2];
  wire [ETA_W-1:0] eta_field = eta_clamp ? {eta_sum[AXIS_W-1], {(ETA_W - 1) {~eta_sum[AXIS_W-1]}}} :
                               eta_sum[ETA_W-1:0];
  wire [PHI_W-1:0] phi_low = phi_sum[PHI_W-1:0];
  wire [PHI_W-1:0] phi_wrapped = (phi_sum < PHI_LOW) ? phi_low + PHI_TURN :
                                 (phi_sum > PHI_HIGH) ? phi_low - PHI_TURN : phi_low;

  reg [PT_W-1:0] axis_pt_reg;
  reg [COUNT_W-1:0] axis_count_reg;
  reg axis_found_reg;
  reg axis_saturated_reg;
  reg [ETA_W-1:0] axis_eta_reg;
  reg [PHI_W-1:0] axis_phi_reg;

  always @(posedge clk) begin
    axis_pt_reg        <= late_pt;
    axis_count_reg     <= late_count;
    axis_found_reg     <= late_found;
    axis_saturated_reg <= late_clamp | eta_clamp;
    axis_eta_reg       <= eta_field;
    axis_phi_reg       <= phi_wrapped;
  end

  // Output beat
  wire [DATA_W-1:0] word;
  assign word[`BRM_JET_WPT]    = axis_pt_reg;
  assign word[`BRM_JET_WETA]   = axis_eta_reg;
  assign word[`BRM_JET_WPHI]   = axis_phi_reg;
  assign word[`BRM_JET_WCOUNT] = axis_count_reg;
  assign word[`BRM_JET_WSAT]   = axis_saturated_reg;
  assign word[DATA_W-1:`BRM_JET_WSAT+1] = {(DATA_W - `BRM_JET_WSAT - 1) {1'b0}};

  wire out_valid = valid_reg[STAGES-2];
  wire [USER_W-1:0] user = {
    {(USER_W - ID_W - FLAGS_W - 1) {1'b0}}, overflow_reg, flags_reg, id_reg
  };

  reg [DATA_W-1:0] out_data_reg;
  reg [USER_W-1:0] out_user_reg;
  reg out_overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_data_reg     <= {DATA_W{1'b0}};
      out_user_reg     <= {USER_W{1'b0}};
      out_overflow_reg <= 1'b0;
    end else begin
      out_data_reg     <= (out_valid & axis_found_reg) ? word : {DATA_W{1'b0}};
      out_user_reg     <= out_valid ? user : {USER_W{1'b0}};
      out_overflow_reg <= out_valid & first_reg[STAGES-2] & overflow_reg;
    end
  end

  assign m_axis_jet_tdata  = out_data_reg;
  assign m_axis_jet_tvalid = valid_reg[STAGES-1];
  assign m_axis_jet_tlast  = last_reg[STAGES-1];
  assign m_axis_jet_tuser  = out_user_reg;
  assign ev_jet_overflow   = out_overflow_reg;

endmodule
