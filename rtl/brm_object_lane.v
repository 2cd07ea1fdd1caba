`include "brm_defs.vh"

// Object lane of one output lane. The capture holds each event's 288
// candidates in a bank that stays frozen while the jet cone and the tau cone
// run their steps side by side. The tau sum reduces the masks of each tau
// step against the frozen bank, and the jet sum reads the bank row by row once
// the cones are done.
module brm_object_lane (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [ `BRM_N_STREAMS*`BRM_DATA_W-1:0] s_cand_tdata,
    input  wire [             `BRM_N_STREAMS-1:0] s_cand_tvalid,
    input  wire [             `BRM_N_STREAMS-1:0] s_cand_tlast,
    input  wire [`BRM_N_STREAMS*`BRM_TUSER_W-1:0] s_cand_tuser,
    input  wire [             `BRM_JET_CFG_W-1:0] s_jet_cfg0,
    input  wire [             `BRM_JET_CFG_W-1:0] s_jet_cfg1,
    input  wire [             `BRM_TAU_CFG_W-1:0] s_tau_cfg0,
    input  wire [             `BRM_TAU_CFG_W-1:0] s_tau_cfg1,
    output wire [                `BRM_DATA_W-1:0] m_axis_jet_tdata,
    output wire                                   m_axis_jet_tvalid,
    output wire                                   m_axis_jet_tlast,
    output wire [               `BRM_TUSER_W-1:0] m_axis_jet_tuser,
    output wire                                   ev_jet_overflow,
    output wire [                `BRM_DATA_W-1:0] m_axis_tau_tdata,
    output wire                                   m_axis_tau_tvalid,
    output wire                                   m_axis_tau_tlast,
    output wire [               `BRM_TUSER_W-1:0] m_axis_tau_tuser,
    output wire                                   ev_tau_overflow
);

  localparam N_STREAMS = `BRM_N_STREAMS;
  localparam N_BEATS = `BRM_JET_BEATS;
  localparam N_CAND = `BRM_JET_N_CAND;
  localparam REGION_SIZE = `BRM_JET_REGION_SIZE;
  localparam N_JETS = `BRM_JET_N;
  localparam PT_W = `BRM_JET_CAND_PT_W;
  localparam ETA_W = `BRM_ETA_W;
  localparam PHI_W = `BRM_PHI_W;
  localparam INDEX_W = `BRM_JET_INDEX_W;
  localparam ID_W = `BRM_ID_W;
  localparam FLAGS_W = `BRM_JET_FLAGS_W;
  localparam CFG_W = `BRM_JET_CFG_W;
  localparam SUM_PT_W = `BRM_JET_PT_SUM_W;
  localparam MOM_W = `BRM_JET_MOM_W;
  localparam COUNT_W = `BRM_JET_COUNT_W;
  localparam N_TAUS = `BRM_TAU_N;
  localparam HALF = `BRM_TAU_HALF;
  localparam TYPE_W = `BRM_TYPE_W;
  localparam TAU_CFG_W = `BRM_TAU_CFG_W;
  localparam STEP_W = `BRM_TAU_STEP_W;
  localparam TAU_SUM_W = `BRM_TAU_SUM_W;
  localparam TAU_COUNT_W = `BRM_TAU_COUNT_W;
  localparam TAU_CHARGE_W = `BRM_TAU_CHARGE_W;
  localparam ISO_REL_W = `BRM_TAU_ISO_REL_W;

  // Capture to the cones
  wire                           cone_start;
  wire [               ID_W-1:0] cone_id;
  wire [            FLAGS_W-1:0] cone_flags;
  wire [              CFG_W-1:0] cone_cfg;
  wire [        N_CAND*PT_W-1:0] cone_pt;
  wire [       N_CAND*ETA_W-1:0] cone_eta;
  wire [       N_CAND*PHI_W-1:0] cone_phi;
  wire [             N_CAND-1:0] cone_free;
  wire [          TAU_CFG_W-1:0] cone_tau_cfg;
  wire [      N_CAND*TYPE_W-1:0] cone_type;
  wire [             N_CAND-1:0] cone_charge;

  // Jet cone to capture
  wire                           join_valid;
  wire [             N_CAND-1:0] join_mask;
  wire [            INDEX_W-1:0] join_index;

  // Jet cone to jet sum
  wire                           seed_valid;
  wire [             N_JETS-1:0] seed_found;
  wire [       N_JETS*ETA_W-1:0] seed_eta;
  wire [       N_JETS*PHI_W-1:0] seed_phi;
  wire [               ID_W-1:0] seed_id;
  wire [            FLAGS_W-1:0] seed_flags;
  wire                           seed_overflow;

  // Capture to jet sum
  wire                           feed_valid;
  wire [     N_STREAMS*PT_W-1:0] feed_pt;
  wire [    N_STREAMS*ETA_W-1:0] feed_eta;
  wire [    N_STREAMS*PHI_W-1:0] feed_phi;
  wire [          N_STREAMS-1:0] feed_joined;
  wire [  N_STREAMS*INDEX_W-1:0] feed_index;

  // Jet sum to jet output
  wire                           sum_valid;
  wire [    N_JETS*SUM_PT_W-1:0] sum_pt;
  wire [       N_JETS*MOM_W-1:0] sum_eta;
  wire [       N_JETS*MOM_W-1:0] sum_phi;
  wire [     N_JETS*COUNT_W-1:0] sum_count;
  wire [             N_JETS-1:0] sum_found;
  wire [       N_JETS*ETA_W-1:0] sum_seed_eta;
  wire [       N_JETS*PHI_W-1:0] sum_seed_phi;
  wire [               ID_W-1:0] sum_id;
  wire [            FLAGS_W-1:0] sum_flags;
  wire                           sum_overflow;

  // Tau cone to tau sum
  wire                           mask_valid;
  wire                           mask_half;
  wire [             STEP_W-1:0] mask_step;
  wire [               HALF-1:0] mask_prong;
  wire [               HALF-1:0] mask_strip;
  wire [               HALF-1:0] mask_iso;
  wire                           step_found;
  wire [              ETA_W-1:0] step_eta;
  wire [              PHI_W-1:0] step_phi;
  wire                           tau_done;
  wire [               ID_W-1:0] tau_done_id;
  wire [            FLAGS_W-1:0] tau_done_flags;
  wire [          ISO_REL_W-1:0] tau_done_iso_rel;
  wire                           tau_done_overflow;

  // Tau sum to tau output
  wire                           rec_valid;
  wire [             N_TAUS-1:0] rec_found;
  wire [       N_TAUS*ETA_W-1:0] rec_eta;
  wire [       N_TAUS*PHI_W-1:0] rec_phi;
  wire [   N_TAUS*TAU_SUM_W-1:0] rec_pt;
  wire [   N_TAUS*TAU_SUM_W-1:0] rec_iso;
  wire [ N_TAUS*TAU_COUNT_W-1:0] rec_prongs;
  wire [ N_TAUS*TAU_COUNT_W-1:0] rec_strips;
  wire [N_TAUS*TAU_CHARGE_W-1:0] rec_charge;
  wire [               ID_W-1:0] rec_id;
  wire [            FLAGS_W-1:0] rec_flags;
  wire [          ISO_REL_W-1:0] rec_iso_rel;
  wire                           rec_overflow;

  brm_object_capture #(
      .N_STREAMS(N_STREAMS),
      .N_BEATS  (N_BEATS)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_cand_tdata  (s_cand_tdata),
      .s_cand_tvalid (s_cand_tvalid),
      .s_cand_tlast  (s_cand_tlast),
      .s_cand_tuser  (s_cand_tuser),
      .s_jet_cfg0    (s_jet_cfg0),
      .s_jet_cfg1    (s_jet_cfg1),
      .s_tau_cfg0    (s_tau_cfg0),
      .s_tau_cfg1    (s_tau_cfg1),
      .s_join_valid  (join_valid),
      .s_join        (join_mask),
      .s_join_index  (join_index),
      .s_feed_start  (seed_valid),
      .m_cone_start  (cone_start),
      .m_cone_id     (cone_id),
      .m_cone_flags  (cone_flags),
      .m_cone_cfg    (cone_cfg),
      .m_cone_tau_cfg(cone_tau_cfg),
      .m_cone_pt     (cone_pt),
      .m_cone_eta    (cone_eta),
      .m_cone_phi    (cone_phi),
      .m_cone_type   (cone_type),
      .m_cone_charge (cone_charge),
      .m_cone_free   (cone_free),
      .m_feed_valid  (feed_valid),
      .m_feed_pt     (feed_pt),
      .m_feed_eta    (feed_eta),
      .m_feed_phi    (feed_phi),
      .m_feed_joined (feed_joined),
      .m_feed_index  (feed_index)
  );

  brm_jet_cone #(
      .N_CAND     (N_CAND),
      .REGION_SIZE(REGION_SIZE),
      .N_JETS     (N_JETS)
  ) u_jet_cone (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cone_start   (cone_start),
      .s_cone_id      (cone_id),
      .s_cone_flags   (cone_flags),
      .s_cone_cfg     (cone_cfg),
      .s_cone_pt      (cone_pt),
      .s_cone_eta     (cone_eta),
      .s_cone_phi     (cone_phi),
      .s_cone_free    (cone_free),
      .m_join_valid   (join_valid),
      .m_join         (join_mask),
      .m_join_index   (join_index),
      .m_seed_valid   (seed_valid),
      .m_seed_found   (seed_found),
      .m_seed_eta     (seed_eta),
      .m_seed_phi     (seed_phi),
      .m_seed_id      (seed_id),
      .m_seed_flags   (seed_flags),
      .m_seed_overflow(seed_overflow)
  );

  brm_jet_sum #(
      .N_STREAMS(N_STREAMS),
      .N_BEATS  (N_BEATS),
      .N_JETS   (N_JETS)
  ) u_jet_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_seed_valid   (seed_valid),
      .s_seed_found   (seed_found),
      .s_seed_eta     (seed_eta),
      .s_seed_phi     (seed_phi),
      .s_seed_id      (seed_id),
      .s_seed_flags   (seed_flags),
      .s_seed_overflow(seed_overflow),
      .s_feed_valid   (feed_valid),
      .s_feed_pt      (feed_pt),
      .s_feed_eta     (feed_eta),
      .s_feed_phi     (feed_phi),
      .s_feed_joined  (feed_joined),
      .s_feed_index   (feed_index),
      .m_sum_valid    (sum_valid),
      .m_sum_pt       (sum_pt),
      .m_sum_eta      (sum_eta),
      .m_sum_phi      (sum_phi),
      .m_sum_count    (sum_count),
      .m_sum_found    (sum_found),
      .m_sum_seed_eta (sum_seed_eta),
      .m_sum_seed_phi (sum_seed_phi),
      .m_sum_id       (sum_id),
      .m_sum_flags    (sum_flags),
      .m_sum_overflow (sum_overflow)
  );

  brm_jet_out #(
      .N_JETS(N_JETS)
  ) u_jet_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_sum_valid      (sum_valid),
      .s_sum_pt         (sum_pt),
      .s_sum_eta        (sum_eta),
      .s_sum_phi        (sum_phi),
      .s_sum_count      (sum_count),
      .s_sum_found      (sum_found),
      .s_sum_seed_eta   (sum_seed_eta),
      .s_sum_seed_phi   (sum_seed_phi),
      .s_sum_id         (sum_id),
      .s_sum_flags      (sum_flags),
      .s_sum_overflow   (sum_overflow),
      .m_axis_jet_tdata (m_axis_jet_tdata),
      .m_axis_jet_tvalid(m_axis_jet_tvalid),
      .m_axis_jet_tlast (m_axis_jet_tlast),
      .m_axis_jet_tuser (m_axis_jet_tuser),
      .ev_jet_overflow  (ev_jet_overflow)
  );

  // Tau builder, reading the same frozen bank as the jet cone
  brm_tau_cone #(
      .N_CAND     (N_CAND),
      .REGION_SIZE(REGION_SIZE),
      .N_TAUS     (N_TAUS)
  ) u_tau_cone (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cone_start   (cone_start),
      .s_cone_id      (cone_id),
      .s_cone_flags   (cone_flags),
      .s_cone_cfg     (cone_tau_cfg),
      .s_cone_pt      (cone_pt),
      .s_cone_eta     (cone_eta),
      .s_cone_phi     (cone_phi),
      .s_cone_type    (cone_type),
      .s_cone_free    (cone_free),
      .m_mask_valid   (mask_valid),
      .m_mask_half    (mask_half),
      .m_mask_step    (mask_step),
      .m_mask_prong   (mask_prong),
      .m_mask_strip   (mask_strip),
      .m_mask_iso     (mask_iso),
      .m_step_found   (step_found),
      .m_step_eta     (step_eta),
      .m_step_phi     (step_phi),
      .m_done         (tau_done),
      .m_done_id      (tau_done_id),
      .m_done_flags   (tau_done_flags),
      .m_done_iso_rel (tau_done_iso_rel),
      .m_done_overflow(tau_done_overflow)
  );

  brm_tau_sum #(
      .N_CAND(N_CAND),
      .N_TAUS(N_TAUS)
  ) u_tau_sum (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_mask_valid   (mask_valid),
      .s_mask_half    (mask_half),
      .s_mask_step    (mask_step),
      .s_mask_prong   (mask_prong),
      .s_mask_strip   (mask_strip),
      .s_mask_iso     (mask_iso),
      .s_step_found   (step_found),
      .s_step_eta     (step_eta),
      .s_step_phi     (step_phi),
      .s_bank_pt      (cone_pt),
      .s_bank_charge  (cone_charge),
      .s_done         (tau_done),
      .s_done_id      (tau_done_id),
      .s_done_flags   (tau_done_flags),
      .s_done_iso_rel (tau_done_iso_rel),
      .s_done_overflow(tau_done_overflow),
      .m_rec_valid    (rec_valid),
      .m_rec_found    (rec_found),
      .m_rec_eta      (rec_eta),
      .m_rec_phi      (rec_phi),
      .m_rec_pt       (rec_pt),
      .m_rec_iso      (rec_iso),
      .m_rec_prongs   (rec_prongs),
      .m_rec_strips   (rec_strips),
      .m_rec_charge   (rec_charge),
      .m_rec_id       (rec_id),
      .m_rec_flags    (rec_flags),
      .m_rec_iso_rel  (rec_iso_rel),
      .m_rec_overflow (rec_overflow)
  );

  brm_tau_out #(
      .N_TAUS(N_TAUS)
  ) u_tau_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_rec_valid      (rec_valid),
      .s_rec_found      (rec_found),
      .s_rec_eta        (rec_eta),
      .s_rec_phi        (rec_phi),
      .s_rec_pt         (rec_pt),
      .s_rec_iso        (rec_iso),
      .s_rec_prongs     (rec_prongs),
      .s_rec_strips     (rec_strips),
      .s_rec_charge     (rec_charge),
      .s_rec_id         (rec_id),
      .s_rec_flags      (rec_flags),
      .s_rec_iso_rel    (rec_iso_rel),
      .s_rec_overflow   (rec_overflow),
      .m_axis_tau_tdata (m_axis_tau_tdata),
      .m_axis_tau_tvalid(m_axis_tau_tvalid),
      .m_axis_tau_tlast (m_axis_tau_tlast),
      .m_axis_tau_tuser (m_axis_tau_tuser),
      .ev_tau_overflow  (ev_tau_overflow)
  );

endmodule
