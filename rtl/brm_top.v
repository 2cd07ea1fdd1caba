`include "brm_defs.vh"

// Broome-PFC chip top. The distributor steers each slot's events from any of
// the six input lanes to the instance of that slot, the collector returns each
// instance's events on its own output lane at fixed latency, and the CSR block
// serves APB and the instances' shadow configuration. An object lane per
// output lane finds the jets and taus of the candidates as they leave the chip.
module brm_top (
    input wire clk,
    input wire rst_n,
    input wire s_apb_presetn,

    // Input lanes, lane l link k at index 21 x l + k
    input  wire [`BRM_N_LANES*`BRM_N_LINKS*`BRM_DATA_W-1:0] s_axis_link_tdata,
    input  wire [            `BRM_N_LANES*`BRM_N_LINKS-1:0] s_axis_link_tvalid,
    input  wire [            `BRM_N_LANES*`BRM_N_LINKS-1:0] s_axis_link_tlast,
    output wire [            `BRM_N_LANES*`BRM_N_LINKS-1:0] s_axis_link_tready,

    // Output lanes, lane s stream p at index 6 x s + p
    output wire [ `BRM_N_INST*`BRM_N_STREAMS*`BRM_DATA_W-1:0] m_axis_cand_tdata,
    output wire [             `BRM_N_INST*`BRM_N_STREAMS-1:0] m_axis_cand_tvalid,
    output wire [             `BRM_N_INST*`BRM_N_STREAMS-1:0] m_axis_cand_tlast,
    output wire [`BRM_N_INST*`BRM_N_STREAMS*`BRM_TUSER_W-1:0] m_axis_cand_tuser,

    // Jet streams, lane s at index s
    output wire [ `BRM_N_INST*`BRM_DATA_W-1:0] m_axis_jet_tdata,
    output wire [             `BRM_N_INST-1:0] m_axis_jet_tvalid,
    output wire [             `BRM_N_INST-1:0] m_axis_jet_tlast,
    output wire [`BRM_N_INST*`BRM_TUSER_W-1:0] m_axis_jet_tuser,

    // Tau streams, lane s at index s
    output wire [ `BRM_N_INST*`BRM_DATA_W-1:0] m_axis_tau_tdata,
    output wire [             `BRM_N_INST-1:0] m_axis_tau_tvalid,
    output wire [             `BRM_N_INST-1:0] m_axis_tau_tlast,
    output wire [`BRM_N_INST*`BRM_TUSER_W-1:0] m_axis_tau_tuser,

    // APB4 slave
    input  wire [15:0] s_apb_paddr,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq
);

  localparam N_INST = `BRM_N_INST;
  localparam N_LINKS = `BRM_N_LINKS;
  localparam N_OBJ = `BRM_N_OBJ_LINKS;
  localparam DATA_W = `BRM_DATA_W;
  localparam N_STREAMS = `BRM_N_STREAMS;
  localparam TUSER_W = `BRM_TUSER_W;
  localparam JET_CFG_W = `BRM_JET_CFG_W;
  localparam TAU_CFG_W = `BRM_TAU_CFG_W;

  // Distributor to instances
  wire [   N_INST*N_LINKS*DATA_W-1:0] link_tdata;
  wire [          N_INST*N_LINKS-1:0] link_tvalid;
  wire [          N_INST*N_LINKS-1:0] link_tlast;
  wire [                  N_INST-1:0] evt_valid;
  wire [        N_INST*`BRM_ID_W-1:0] evt_id;
  wire [    N_INST*`BRM_OFFSET_W-1:0] evt_offset;
  wire [    N_INST*`BRM_OFFSET_W-1:0] evt_advance;
  wire [                  N_INST-1:0] sched_valid;
  wire [        N_INST*`BRM_ID_W-1:0] sched_id;
  wire [    N_INST*`BRM_OFFSET_W-1:0] sched_offset;
  wire                                ev_tm_error;
  wire [                         6:0] ev_discard_cnt;

  // Instances to collector
  wire [ N_INST*N_STREAMS*DATA_W-1:0] cand_tdata;
  wire [        N_INST*N_STREAMS-1:0] cand_tvalid;
  wire [        N_INST*N_STREAMS-1:0] cand_tlast;
  wire [N_INST*N_STREAMS*TUSER_W-1:0] cand_tuser;
  wire                                ev_subst;
  wire                                ev_order_error;

  // Register bus
  wire [                  N_INST-1:0] reg_wr;
  wire [                  N_INST-1:0] reg_rd;
  wire [         `BRM_REG_ADDR_W-1:0] reg_addr;
  wire [                        31:0] reg_wdata;
  wire [                         3:0] reg_strb;
  wire [               N_INST*32-1:0] reg_rdata;
  wire [                  N_INST-1:0] reg_ready;
  wire [                  N_INST-1:0] reg_error;
  wire                                commit_req;
  wire [                  N_INST-1:0] commit_ack;
  wire [                  N_INST-1:0] soft_reset;
  wire [                  N_INST-1:0] cnt_clear;
  wire [                  N_INST-1:0] inst_flagged;

  // Jet and tau configuration and overflow strobes
  wire [        N_INST*JET_CFG_W-1:0] jet_cfg0;
  wire [        N_INST*JET_CFG_W-1:0] jet_cfg1;
  wire [                  N_INST-1:0] ev_jet_overflow;
  wire [        N_INST*TAU_CFG_W-1:0] tau_cfg0;
  wire [        N_INST*TAU_CFG_W-1:0] tau_cfg1;
  wire [                  N_INST-1:0] ev_tau_overflow;

  // Resets
  wire [                  N_INST-1:0] inst_rst_n;
  wire                                cfg_rst_n;

  // The active configuration loads its defaults only while both resets are
  // asserted, so neither reset alone changes what the instances run.
  assign cfg_rst_n  = rst_n | s_apb_presetn;

  // Each instance registers its own copies of this request, one per unit,
  // so an instance is in reset from the cycle after the request.
  assign inst_rst_n = {N_INST{rst_n}} & ~soft_reset;

  // Time-multiplex distributor
  brm_tm_distributor u_distributor (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_link_tdata (s_axis_link_tdata),
      .s_axis_link_tvalid(s_axis_link_tvalid),
      .s_axis_link_tlast (s_axis_link_tlast),
      .s_axis_link_tready(s_axis_link_tready),
      .m_link_tdata      (link_tdata),
      .m_link_tvalid     (link_tvalid),
      .m_link_tlast      (link_tlast),
      .m_evt_valid       (evt_valid),
      .m_evt_id          (evt_id),
      .m_evt_offset      (evt_offset),
      .m_evt_advance     (evt_advance),
      .m_sched_valid     (sched_valid),
      .m_sched_id        (sched_id),
      .m_sched_offset    (sched_offset),
      .ev_tm_error       (ev_tm_error),
      .ev_discard_cnt    (ev_discard_cnt)
  );

  // Correlator instances
  genvar inst;
  generate
    for (inst = 0; inst < N_INST; inst = inst + 1) begin : g_inst
      localparam LINK_BASE = inst * N_LINKS;
      localparam STREAM_BASE = inst * N_STREAMS;
      localparam [`BRM_SLOT_W-1:0] SLOT = inst;

      brm_instance u_instance (
          .clk               (clk),
          .rst_n             (inst_rst_n[inst]),
          .cfg_rst_n         (cfg_rst_n),
          .presetn           (s_apb_presetn),
          .s_evt_valid       (evt_valid[inst]),
          .s_evt_id          (evt_id[inst*`BRM_ID_W+:`BRM_ID_W]),
          .s_evt_slot        (SLOT),
          .s_evt_offset      (evt_offset[inst*`BRM_OFFSET_W+:`BRM_OFFSET_W]),
          .s_evt_advance     (evt_advance[inst*`BRM_OFFSET_W+:`BRM_OFFSET_W]),
          .s_axis_obj_tdata  (link_tdata[LINK_BASE*DATA_W+:N_OBJ*DATA_W]),
          .s_axis_obj_tvalid (link_tvalid[LINK_BASE+:N_OBJ]),
          .s_axis_obj_tlast  (link_tlast[LINK_BASE+:N_OBJ]),
          .s_axis_vtx_tdata  (link_tdata[(LINK_BASE+N_OBJ)*DATA_W+:DATA_W]),
          .s_axis_vtx_tvalid (link_tvalid[LINK_BASE+N_OBJ]),
          .s_axis_vtx_tlast  (link_tlast[LINK_BASE+N_OBJ]),
          .m_axis_cand_tdata (cand_tdata[STREAM_BASE*DATA_W+:N_STREAMS*DATA_W]),
          .m_axis_cand_tvalid(cand_tvalid[STREAM_BASE+:N_STREAMS]),
          .m_axis_cand_tlast (cand_tlast[STREAM_BASE+:N_STREAMS]),
          .m_axis_cand_tuser (cand_tuser[STREAM_BASE*TUSER_W+:N_STREAMS*TUSER_W]),
          .s_reg_wr          (reg_wr[inst]),
          .s_reg_rd          (reg_rd[inst]),
          .s_reg_addr        (reg_addr),
          .s_reg_wdata       (reg_wdata),
          .s_reg_strb        (reg_strb),
          .m_reg_rdata       (reg_rdata[inst*32+:32]),
          .m_reg_ready       (reg_ready[inst]),
          .m_reg_error       (reg_error[inst]),
          .cfg_commit_req    (commit_req),
          .m_commit_ack      (commit_ack[inst]),
          .cnt_clear         (cnt_clear[inst]),
          .m_flagged_event   (inst_flagged[inst]),
          .m_jet_cfg0        (jet_cfg0[inst*JET_CFG_W+:JET_CFG_W]),
          .m_jet_cfg1        (jet_cfg1[inst*JET_CFG_W+:JET_CFG_W]),
          .m_tau_cfg0        (tau_cfg0[inst*TAU_CFG_W+:TAU_CFG_W]),
          .m_tau_cfg1        (tau_cfg1[inst*TAU_CFG_W+:TAU_CFG_W])
      );
    end
  endgenerate

  // Time-multiplex collector
  brm_tm_collector u_collector (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_sched_valid     (sched_valid),
      .s_sched_id        (sched_id),
      .s_sched_offset    (sched_offset),
      .s_cand_tdata      (cand_tdata),
      .s_cand_tvalid     (cand_tvalid),
      .s_cand_tlast      (cand_tlast),
      .s_cand_tuser      (cand_tuser),
      .m_axis_cand_tdata (m_axis_cand_tdata),
      .m_axis_cand_tvalid(m_axis_cand_tvalid),
      .m_axis_cand_tlast (m_axis_cand_tlast),
      .m_axis_cand_tuser (m_axis_cand_tuser),
      .ev_subst          (ev_subst),
      .ev_order_error    (ev_order_error)
  );

  // Object lanes. They read the output ports, so substituted and cut-short events
  // reach them as they leave, and they take rst_n unregistered, as the
  // collector does.
  genvar lane;
  generate
    for (lane = 0; lane < N_INST; lane = lane + 1) begin : g_object
      localparam STREAM_BASE = lane * N_STREAMS;

      brm_object_lane u_object_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .s_cand_tdata     (m_axis_cand_tdata[STREAM_BASE*DATA_W+:N_STREAMS*DATA_W]),
          .s_cand_tvalid    (m_axis_cand_tvalid[STREAM_BASE+:N_STREAMS]),
          .s_cand_tlast     (m_axis_cand_tlast[STREAM_BASE+:N_STREAMS]),
          .s_cand_tuser     (m_axis_cand_tuser[STREAM_BASE*TUSER_W+:N_STREAMS*TUSER_W]),
          .s_jet_cfg0       (jet_cfg0[lane*JET_CFG_W+:JET_CFG_W]),
          .s_jet_cfg1       (jet_cfg1[lane*JET_CFG_W+:JET_CFG_W]),
          .s_tau_cfg0       (tau_cfg0[lane*TAU_CFG_W+:TAU_CFG_W]),
          .s_tau_cfg1       (tau_cfg1[lane*TAU_CFG_W+:TAU_CFG_W]),
          .m_axis_jet_tdata (m_axis_jet_tdata[lane*DATA_W+:DATA_W]),
          .m_axis_jet_tvalid(m_axis_jet_tvalid[lane]),
          .m_axis_jet_tlast (m_axis_jet_tlast[lane]),
          .m_axis_jet_tuser (m_axis_jet_tuser[lane*TUSER_W+:TUSER_W]),
          .ev_jet_overflow  (ev_jet_overflow[lane]),
          .m_axis_tau_tdata (m_axis_tau_tdata[lane*DATA_W+:DATA_W]),
          .m_axis_tau_tvalid(m_axis_tau_tvalid[lane]),
          .m_axis_tau_tlast (m_axis_tau_tlast[lane]),
          .m_axis_tau_tuser (m_axis_tau_tuser[lane*TUSER_W+:TUSER_W]),
          .ev_tau_overflow  (ev_tau_overflow[lane])
      );
    end
  endgenerate

  // Control and status
  brm_csr u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .presetn        (s_apb_presetn),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .m_reg_wr       (reg_wr),
      .m_reg_rd       (reg_rd),
      .m_reg_addr     (reg_addr),
      .m_reg_wdata    (reg_wdata),
      .m_reg_strb     (reg_strb),
      .s_reg_rdata    (reg_rdata),
      .s_reg_ready    (reg_ready),
      .s_reg_error    (reg_error),
      .m_commit_req   (commit_req),
      .s_commit_ack   (commit_ack),
      .m_soft_reset   (soft_reset),
      .m_cnt_clear    (cnt_clear),
      .ev_inst_flagged(inst_flagged),
      .ev_tm_error    (ev_tm_error),
      .ev_subst       (ev_subst),
      .ev_order_error (ev_order_error),
      .ev_discard_cnt (ev_discard_cnt),
      .ev_jet_overflow(ev_jet_overflow),
      .ev_tau_overflow(ev_tau_overflow)
  );

endmodule
