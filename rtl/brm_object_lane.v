`include "brm_defs.vh"

// Jet lane of one output lane
module brm_object_lane (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [ `BRM_N_STREAMS*`BRM_DATA_W-1:0] s_cand_tdata,
    input  wire [             `BRM_N_STREAMS-1:0] s_cand_tvalid,
    input  wire [             `BRM_N_STREAMS-1:0] s_cand_tlast,
    input  wire [`BRM_N_STREAMS*`BRM_TUSER_W-1:0] s_cand_tuser,
    input  wire [             `BRM_JET_CFG_W-1:0] s_jet_cfg0,
    input  wire [             `BRM_JET_CFG_W-1:0] s_jet_cfg1,
    output wire [                `BRM_DATA_W-1:0] m_axis_jet_tdata,
    output wire                                   m_axis_jet_tvalid,
    output wire                                   m_axis_jet_tlast,
    output wire [               `BRM_TUSER_W-1:0] m_axis_jet_tuser,
    output wire                                   ev_jet_overflow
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

  // Capture to cone
  wire                         cone_start;
  wire [             ID_W-1:0] cone_id;
  wire [          FLAGS_W-1:0] cone_flags;
  wire [            CFG_W-1:0] cone_cfg;
  wire [      N_CAND*PT_W-1:0] cone_pt;
  wire [     N_CAND*ETA_W-1:0] cone_eta;
  wire [     N_CAND*PHI_W-1:0] cone_phi;
  wire [           N_CAND-1:0] cone_free;

  // Cone to capture
  wire                         join_valid;
  wire [           N_CAND-1:0] join_mask;
  wire [          INDEX_W-1:0] join_index;

  // Cone to sum
  wire                         seed_valid;
  wire [           N_JETS-1:0] seed_found;
  wire [     N_JETS*ETA_W-1:0] seed_eta;
  wire [     N_JETS*PHI_W-1:0] seed_phi;
  wire [             ID_W-1:0] seed_id;
  wire [          FLAGS_W-1:0] seed_flags;
  wire                         seed_overflow;

  // Capture to sum
  wire                         feed_valid;
  wire [   N_STREAMS*PT_W-1:0] feed_pt;
  wire [  N_STREAMS*ETA_W-1:0] feed_eta;
  wire [  N_STREAMS*PHI_W-1:0] feed_phi;
  wire [        N_STREAMS-1:0] feed_joined;
  wire [N_STREAMS*INDEX_W-1:0] feed_index;

  // Sum to output
  wire                         sum_valid;
  wire [  N_JETS*SUM_PT_W-1:0] sum_pt;
  wire [     N_JETS*MOM_W-1:0] sum_eta;
  wire [     N_JETS*MOM_W-1:0] sum_phi;
  wire [   N_JETS*COUNT_W-1:0] sum_count;
  wire [           N_JETS-1:0] sum_found;
  wire [     N_JETS*ETA_W-1:0] sum_seed_eta;
  wire [     N_JETS*PHI_W-1:0] sum_seed_phi;
  wire [             ID_W-1:0] sum_id;
  wire [          FLAGS_W-1:0] sum_flags;
  wire                         sum_overflow;

  brm_object_capture #(
      .N_STREAMS(N_STREAMS),
      .N_BEATS  (N_BEATS)
  ) u_capture (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cand_tdata (s_cand_tdata),
      .s_cand_tvalid(s_cand_tvalid),
      .s_cand_tlast (s_cand_tlast),
      .s_cand_tuser (s_cand_tuser),
      .s_jet_cfg0   (s_jet_cfg0),
      .s_jet_cfg1   (s_jet_cfg1),
      .s_join_valid (join_valid),
      .s_join       (join_mask),
      .s_join_index (join_index),
      .s_feed_start (seed_valid),
      .m_cone_start (cone_start),
      .m_cone_id    (cone_id),
      .m_cone_flags (cone_flags),
      .m_cone_cfg   (cone_cfg),
      .m_cone_pt    (cone_pt),
      .m_cone_eta   (cone_eta),
      .m_cone_phi   (cone_phi),
      .m_cone_free  (cone_free),
      .m_feed_valid (feed_valid),
      .m_feed_pt    (feed_pt),
      .m_feed_eta   (feed_eta),
      .m_feed_phi   (feed_phi),
      .m_feed_joined(feed_joined),
      .m_feed_index (feed_index)
  );

  brm_jet_cone #(
      .N_CAND     (N_CAND),
      .REGION_SIZE(REGION_SIZE),
      .N_JETS     (N_JETS)
  ) u_cone (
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
  ) u_sum (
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
  ) u_out (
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

endmodule
