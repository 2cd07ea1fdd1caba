`include "brm_defs.vh"

// One correlator instance. Twenty link receivers and a vertex receiver check
// and forward one event every 60 cycles, the regionizer sorts the objects into
// 18 regions, and six region pipelines turn three regions each into 16
// candidates per region on their own output stream. The event sequencer times
// everything from the distributor's event start, so the instance never stalls.
module brm_instance (
    input wire clk,
    input wire rst_n,
    input wire cfg_rst_n,
    input wire presetn,

    // Event start
    input wire                     s_evt_valid,
    input wire [    `BRM_ID_W-1:0] s_evt_id,
    input wire [  `BRM_SLOT_W-1:0] s_evt_slot,
    input wire [`BRM_OFFSET_W-1:0] s_evt_offset,
    input wire [`BRM_OFFSET_W-1:0] s_evt_advance,

    // Object and vertex links
    input wire [`BRM_N_OBJ_LINKS*`BRM_DATA_W-1:0] s_axis_obj_tdata,
    input wire [            `BRM_N_OBJ_LINKS-1:0] s_axis_obj_tvalid,
    input wire [            `BRM_N_OBJ_LINKS-1:0] s_axis_obj_tlast,
    input wire [                 `BRM_DATA_W-1:0] s_axis_vtx_tdata,
    input wire                                    s_axis_vtx_tvalid,
    input wire                                    s_axis_vtx_tlast,

    // Candidate streams
    output wire [ `BRM_N_STREAMS*`BRM_DATA_W-1:0] m_axis_cand_tdata,
    output wire [             `BRM_N_STREAMS-1:0] m_axis_cand_tvalid,
    output wire [             `BRM_N_STREAMS-1:0] m_axis_cand_tlast,
    output wire [`BRM_N_STREAMS*`BRM_TUSER_W-1:0] m_axis_cand_tuser,

    // Register bus
    input  wire                       s_reg_wr,
    input  wire                       s_reg_rd,
    input  wire [`BRM_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [               31:0] s_reg_wdata,
    input  wire [                3:0] s_reg_strb,
    output wire [               31:0] m_reg_rdata,
    output wire                       m_reg_ready,
    output wire                       m_reg_error,
    input  wire                       cfg_commit_req,
    output wire                       m_commit_ack,
    input  wire                       cnt_clear,
    output wire                       m_flagged_event,

    // Jet and tau configuration of the active banks, one per epoch parity
    output wire [`BRM_JET_CFG_W-1:0] m_jet_cfg0,
    output wire [`BRM_JET_CFG_W-1:0] m_jet_cfg1,
    output wire [`BRM_TAU_CFG_W-1:0] m_tau_cfg0,
    output wire [`BRM_TAU_CFG_W-1:0] m_tau_cfg1
);

  localparam N_LINKS = `BRM_N_OBJ_LINKS;
  localparam N_REGIONS = `BRM_N_REGIONS;
  localparam N_PIPES = `BRM_N_PIPES;
  localparam PAYLOAD_W = `BRM_PAYLOAD_W;
  localparam POS_W = `BRM_POS_W;
  localparam ROBJ_W = `BRM_ROBJ_W;
  localparam CAP_TRK = `BRM_CAP_TRK;
  localparam CAP_CLU = `BRM_CAP_CLU;
  localparam CAP_MU = `BRM_CAP_MU;
  localparam DROPS_W = N_REGIONS * 3 * `BRM_DROP_W;
  localparam FIRST_MU_LINK = `BRM_N_TRK_LINKS + `BRM_N_CLU_LINKS;
  localparam [3:0] SPY_GROUP = 4'hC;
  localparam REGS_STROBES_W = 5 + 3 * `BRM_N_LINKS;
  localparam PIPE_STROBES_W = 18 + 4 + `BRM_ID_W + `BRM_FLAGS_W;

  // Receiver timing
  wire                                rx_start;
  wire [               `BRM_ID_W-1:0] rx_id;
  wire [             `BRM_SLOT_W-1:0] rx_slot;
  wire                                rx_win_hdr;
  wire                                rx_win_evt;
  wire                                rx_deadline;

  // Links after the spy
  wire [     N_LINKS*`BRM_DATA_W-1:0] link_tdata;
  wire [                 N_LINKS-1:0] link_tvalid;
  wire [                 N_LINKS-1:0] link_tlast;
  wire [             `BRM_DATA_W-1:0] vtx_tdata;
  wire                                vtx_tvalid;
  wire                                vtx_tlast;
  wire [               `BRM_ID_W-1:0] check_id;
  wire                                out_playback;
  wire [            `BRM_FLAGS_W-1:0] event_flags;

  // Register bus split
  wire                                spy_hit;
  wire                                regs_ready;
  wire [                        31:0] regs_rdata;
  wire                                spy_ready;
  wire                                spy_error;
  wire [                        31:0] spy_rdata;

  // Receiver outputs
  wire [                 N_LINKS-1:0] obj_valid;
  wire [       N_LINKS*PAYLOAD_W-1:0] obj_data;
  wire [           N_LINKS*POS_W-1:0] obj_pos;
  wire [                 N_LINKS-1:0] obj_eoe;
  wire [                 N_LINKS-1:0] rx_err_crc;
  wire [                 N_LINKS-1:0] rx_err_framing;
  wire [                 N_LINKS-1:0] rx_err_id;
  wire                                vtx_err_crc;
  wire                                vtx_err_framing;
  wire                                vtx_err_id;
  wire [               `BRM_Z0_W-1:0] vtx_zpv;
  wire                                vtx_zpv_valid;

  // Sequencer events
  wire                                ev_event;
  wire                                ev_link_valid;
  wire [            `BRM_N_LINKS-1:0] ev_link_crc;
  wire [            `BRM_N_LINKS-1:0] ev_link_framing;
  wire [            `BRM_N_LINKS-1:0] ev_link_id;
  wire                                ev_overrun;
  wire                                ev_flagged;
  wire                                rgn_close;

  // Regionizer report and banks
  wire                                rpt_valid;
  wire [               N_REGIONS-1:0] rpt_overrun;
  wire [                 DROPS_W-1:0] rpt_drops;
  wire [ N_REGIONS*3*`BRM_LATE_W-1:0] rpt_late_drops;
  wire [N_REGIONS*CAP_TRK*ROBJ_W-1:0] bank_trk;
  wire [N_REGIONS*CAP_CLU*ROBJ_W-1:0] bank_clu;
  wire [ N_REGIONS*CAP_MU*ROBJ_W-1:0] bank_mu;
  wire [             N_REGIONS*5-1:0] bank_trk_cnt;
  wire [             N_REGIONS*5-1:0] bank_clu_cnt;
  wire [             N_REGIONS*3-1:0] bank_mu_cnt;
  wire [               N_REGIONS-1:0] bank_pop;

  // Pipeline schedule
  wire                                load_start;
  wire [                         1:0] load_slot;
  wire [                         2:0] load_pop;
  wire [              `BRM_CTX_W-1:0] load_ctx;
  wire                                load_epoch;
  wire [               `BRM_Z0_W-1:0] load_zpv;
  wire                                load_zpv_valid;
  wire                                out_start;
  wire                                out_retire;
  wire [              `BRM_CTX_W-1:0] out_ctx;
  wire [               `BRM_ID_W-1:0] out_id;
  wire [            `BRM_FLAGS_W-1:0] out_flags;

  // Configuration
  wire                                cfg_epoch;
  wire [              `BRM_CFG_W-1:0] cfg_bank0;
  wire [              `BRM_CFG_W-1:0] cfg_bank1;

  // Copies of the sequencer's strobes at the spy and at the counters
  wire                                spy_out_start;
  wire                                regs_event;
  wire                                regs_flagged;
  wire                                regs_overrun;
  wire                                regs_link_valid;
  wire [            `BRM_N_LINKS-1:0] regs_link_crc;
  wire [            `BRM_N_LINKS-1:0] regs_link_framing;
  wire [            `BRM_N_LINKS-1:0] regs_link_id;
  wire                                regs_drops_valid;

  // Reset copies. rst_n is the unregistered reset request, and every unit
  // registers its own copy of it, so a unit is in reset from the second cycle
  // of the request. The regionizer makes the copies of its queues and region
  // outputs itself. The instance registers take two, one for the 63 link
  // counters and one for the rest, to keep each copy near 2,000 reset pins.
  wire                                seq_rst_n;
  wire                                spy_rst_n;
  wire                                regs_rst_n;
  wire                                regs_link_rst_n;
  wire                                vtx_rst_n;

  brm_reset_copy u_seq_reset (
      .clk    (clk),
      .s_rst_n(rst_n),
      .m_rst_n(seq_rst_n)
  );

  brm_reset_copy u_spy_reset (
      .clk    (clk),
      .s_rst_n(rst_n),
      .m_rst_n(spy_rst_n)
  );

  brm_reset_copy u_regs_reset (
      .clk    (clk),
      .s_rst_n(rst_n),
      .m_rst_n(regs_rst_n)
  );

  brm_reset_copy u_regs_link_reset (
      .clk    (clk),
      .s_rst_n(rst_n),
      .m_rst_n(regs_link_rst_n)
  );

  brm_reset_copy u_vtx_reset (
      .clk    (clk),
      .s_rst_n(rst_n),
      .m_rst_n(vtx_rst_n)
  );

  // Event sequencer
  brm_event_seq u_event_seq (
      .clk            (clk),
      .rst_n          (seq_rst_n),
      .s_evt_valid    (s_evt_valid),
      .s_evt_id       (s_evt_id),
      .s_evt_slot     (s_evt_slot),
      .s_evt_offset   (s_evt_offset),
      .s_evt_advance  (s_evt_advance),
      .cfg_epoch      (cfg_epoch),
      .rx_start       (rx_start),
      .rx_id          (rx_id),
      .rx_slot        (rx_slot),
      .rx_win_hdr     (rx_win_hdr),
      .rx_win_evt     (rx_win_evt),
      .rx_deadline    (rx_deadline),
      .rx_err_crc     (rx_err_crc),
      .rx_err_framing (rx_err_framing),
      .rx_err_id      (rx_err_id),
      .vtx_err_crc    (vtx_err_crc),
      .vtx_err_framing(vtx_err_framing),
      .vtx_err_id     (vtx_err_id),
      .vtx_zpv        (vtx_zpv),
      .vtx_zpv_valid  (vtx_zpv_valid),
      .ev_event       (ev_event),
      .ev_link_valid  (ev_link_valid),
      .ev_link_crc    (ev_link_crc),
      .ev_link_framing(ev_link_framing),
      .ev_link_id     (ev_link_id),
      .rgn_close      (rgn_close),
      .rpt_valid      (rpt_valid),
      .rpt_overrun    (rpt_overrun),
      .rpt_truncated  (|rpt_drops),
      .ev_overrun     (ev_overrun),
      .load_start     (load_start),
      .load_slot      (load_slot),
      .load_pop       (load_pop),
      .load_ctx       (load_ctx),
      .load_epoch     (load_epoch),
      .load_zpv       (load_zpv),
      .load_zpv_valid (load_zpv_valid),
      .out_start      (out_start),
      .out_retire     (out_retire),
      .out_ctx        (out_ctx),
      .out_id         (out_id),
      .out_flags      (out_flags),
      .ev_flagged     (ev_flagged)
  );

  // Spy and playback memory
  brm_spy u_spy (
      .clk              (clk),
      .rst_n            (spy_rst_n),
      .s_evt_valid      (s_evt_valid),
      .s_evt_id         (s_evt_id),
      .s_evt_offset     (s_evt_offset),
      .s_evt_advance    (s_evt_advance),
      .s_axis_obj_tdata (s_axis_obj_tdata),
      .s_axis_obj_tvalid(s_axis_obj_tvalid),
      .s_axis_obj_tlast (s_axis_obj_tlast),
      .s_axis_vtx_tdata (s_axis_vtx_tdata),
      .s_axis_vtx_tvalid(s_axis_vtx_tvalid),
      .s_axis_vtx_tlast (s_axis_vtx_tlast),
      .m_axis_obj_tdata (link_tdata),
      .m_axis_obj_tvalid(link_tvalid),
      .m_axis_obj_tlast (link_tlast),
      .m_axis_vtx_tdata (vtx_tdata),
      .m_axis_vtx_tvalid(vtx_tvalid),
      .m_axis_vtx_tlast (vtx_tlast),
      .rx_id            (rx_id),
      .m_rx_id          (check_id),
      .out_start        (spy_out_start),
      .m_out_playback   (out_playback),
      .s_reg_wr         (s_reg_wr && spy_hit),
      .s_reg_rd         (s_reg_rd && spy_hit),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_strb       (s_reg_strb),
      .m_reg_rdata      (spy_rdata),
      .m_reg_ready      (spy_ready),
      .m_reg_error      (spy_error),
      .cnt_clear        (cnt_clear)
  );

  brm_strobe_copy #(
      .WIDTH(1)
  ) u_spy_strobes (
      .clk   (clk),
      .rst_n (spy_rst_n),
      .s_data(out_retire),
      .m_data(spy_out_start)
  );

  // Register bus return, the spy answers its own group
  assign spy_hit = (s_reg_addr[11:8] == SPY_GROUP);
  assign m_reg_rdata = spy_ready ? spy_rdata : regs_rdata;
  assign m_reg_ready = spy_ready || regs_ready;
  assign m_reg_error = spy_error;

  // The playback flag joins the event flags for the output. Both are read a
  // cycle before the output start, and the pipelines register them.
  assign event_flags = out_flags |
      ({{(`BRM_FLAGS_W - 1) {1'b0}}, out_playback} << `BRM_FLAG_PLAYBACK);

  // Object link receivers
  genvar link;
  generate
    for (link = 0; link < N_LINKS; link = link + 1) begin : g_rx
      wire unit_rst_n;
      wire start;
      wire win_hdr;
      wire win_evt;
      wire deadline;

      brm_reset_copy u_reset (
          .clk    (clk),
          .s_rst_n(rst_n),
          .m_rst_n(unit_rst_n)
      );

      brm_strobe_copy #(
          .WIDTH(4)
      ) u_strobes (
          .clk   (clk),
          .rst_n (unit_rst_n),
          .s_data({rx_start, rx_win_hdr, rx_win_evt, rx_deadline}),
          .m_data({start, win_hdr, win_evt, deadline})
      );

      brm_link_rx #(
          .MAX_OBJ((link >= FIRST_MU_LINK) ? `BRM_MAX_MU_OBJ : `BRM_MAX_OBJ)
      ) u_link_rx (
          .clk          (clk),
          .rst_n        (unit_rst_n),
          .s_axis_tdata (link_tdata[link*`BRM_DATA_W+:`BRM_DATA_W]),
          .s_axis_tvalid(link_tvalid[link]),
          .s_axis_tlast (link_tlast[link]),
          .rx_start     (start),
          .rx_id        (check_id),
          .rx_slot      (rx_slot),
          .rx_win_hdr   (win_hdr),
          .rx_win_evt   (win_evt),
          .rx_deadline  (deadline),
          .m_obj_valid  (obj_valid[link]),
          .m_obj_data   (obj_data[link*PAYLOAD_W+:PAYLOAD_W]),
          .m_obj_pos    (obj_pos[link*POS_W+:POS_W]),
          .m_eoe        (obj_eoe[link]),
          .m_err_crc    (rx_err_crc[link]),
          .m_err_framing(rx_err_framing[link]),
          .m_err_id     (rx_err_id[link])
      );
    end
  endgenerate

  // Vertex receiver
  wire vtx_start;
  wire vtx_win_evt;
  wire vtx_deadline;

  brm_strobe_copy #(
      .WIDTH(3)
  ) u_vtx_strobes (
      .clk   (clk),
      .rst_n (vtx_rst_n),
      .s_data({rx_start, rx_win_evt, rx_deadline}),
      .m_data({vtx_start, vtx_win_evt, vtx_deadline})
  );

  brm_vtx_rx u_vtx_rx (
      .clk          (clk),
      .rst_n        (vtx_rst_n),
      .s_axis_tdata (vtx_tdata),
      .s_axis_tvalid(vtx_tvalid),
      .s_axis_tlast (vtx_tlast),
      .rx_start     (vtx_start),
      .rx_id        (check_id),
      .rx_win_evt   (vtx_win_evt),
      .rx_deadline  (vtx_deadline),
      .m_err_crc    (vtx_err_crc),
      .m_err_framing(vtx_err_framing),
      .m_err_id     (vtx_err_id),
      .m_zpv        (vtx_zpv),
      .m_zpv_valid  (vtx_zpv_valid)
  );

  // Bank pops. Region 3p + j pops with load slot j, and the sequencer sends
  // the pops from flops so that no logic sits at the regionizer's boundary.
  assign bank_pop = {N_PIPES{load_pop}};

  // Regionizer
  brm_regionizer u_regionizer (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_obj_valid   (obj_valid),
      .s_obj_data    (obj_data),
      .s_obj_pos     (obj_pos),
      .s_eoe         (obj_eoe),
      .close         (rgn_close),
      .rpt_valid     (rpt_valid),
      .rpt_overrun   (rpt_overrun),
      .rpt_drops     (rpt_drops),
      .rpt_late_drops(rpt_late_drops),
      .m_bank_trk    (bank_trk),
      .m_bank_clu    (bank_clu),
      .m_bank_mu     (bank_mu),
      .m_bank_trk_cnt(bank_trk_cnt),
      .m_bank_clu_cnt(bank_clu_cnt),
      .m_bank_mu_cnt (bank_mu_cnt),
      .s_bank_pop    (bank_pop)
  );

  // Region pipelines, one per phi sector
  genvar pipe;
  generate
    for (pipe = 0; pipe < N_PIPES; pipe = pipe + 1) begin : g_pipe
      wire                    unit_rst_n;
      wire                    start;
      wire [             1:0] slot;
      wire [  `BRM_CTX_W-1:0] ctx;
      wire                    epoch;
      wire [   `BRM_Z0_W-1:0] zpv;
      wire                    zpv_valid;
      wire                    send;
      wire [  `BRM_CTX_W-1:0] send_ctx;
      wire [   `BRM_ID_W-1:0] send_id;
      wire [`BRM_FLAGS_W-1:0] send_flags;

      brm_reset_copy u_reset (
          .clk    (clk),
          .s_rst_n(rst_n),
          .m_rst_n(unit_rst_n)
      );

      brm_strobe_copy #(
          .WIDTH(PIPE_STROBES_W)
      ) u_strobes (
          .clk(clk),
          .rst_n(unit_rst_n),
          .s_data({
            load_start,
            load_slot,
            load_ctx,
            load_epoch,
            load_zpv,
            load_zpv_valid,
            out_start,
            out_ctx,
            out_id,
            event_flags
          }),
          .m_data({start, slot, ctx, epoch, zpv, zpv_valid, send, send_ctx, send_id, send_flags})
      );

      brm_region_pipe #(
          .SECTOR(pipe)
      ) u_region_pipe (
          .clk           (clk),
          .rst_n         (unit_rst_n),
          .s_bank_trk    (bank_trk[pipe*3*CAP_TRK*ROBJ_W+:3*CAP_TRK*ROBJ_W]),
          .s_bank_clu    (bank_clu[pipe*3*CAP_CLU*ROBJ_W+:3*CAP_CLU*ROBJ_W]),
          .s_bank_mu     (bank_mu[pipe*3*CAP_MU*ROBJ_W+:3*CAP_MU*ROBJ_W]),
          .s_bank_trk_cnt(bank_trk_cnt[pipe*3*5+:3*5]),
          .s_bank_clu_cnt(bank_clu_cnt[pipe*3*5+:3*5]),
          .s_bank_mu_cnt (bank_mu_cnt[pipe*3*3+:3*3]),
          .load_start    (start),
          .load_slot     (slot),
          .load_ctx      (ctx),
          .load_epoch    (epoch),
          .load_zpv      (zpv),
          .load_zpv_valid(zpv_valid),
          .cfg_bank0     (cfg_bank0),
          .cfg_bank1     (cfg_bank1),
          .out_start     (send),
          .out_ctx       (send_ctx),
          .out_id        (send_id),
          .out_flags     (send_flags),
          .m_axis_tdata  (m_axis_cand_tdata[pipe*`BRM_DATA_W+:`BRM_DATA_W]),
          .m_axis_tvalid (m_axis_cand_tvalid[pipe]),
          .m_axis_tlast  (m_axis_cand_tlast[pipe]),
          .m_axis_tuser  (m_axis_cand_tuser[pipe*`BRM_TUSER_W+:`BRM_TUSER_W])
      );
    end
  endgenerate

  // Configuration and counters
  brm_strobe_copy #(
      .WIDTH(REGS_STROBES_W)
  ) u_regs_strobes (
      .clk(clk),
      .rst_n(regs_rst_n),
      .s_data({
        ev_event,
        ev_flagged,
        ev_overrun,
        ev_link_valid,
        ev_link_crc,
        ev_link_framing,
        ev_link_id,
        rpt_valid
      }),
      .m_data({
        regs_event,
        regs_flagged,
        regs_overrun,
        regs_link_valid,
        regs_link_crc,
        regs_link_framing,
        regs_link_id,
        regs_drops_valid
      })
  );

  assign m_flagged_event = regs_flagged;

  brm_inst_regs u_inst_regs (
      .clk            (clk),
      .rst_n          (regs_rst_n),
      .link_rst_n     (regs_link_rst_n),
      .presetn        (presetn),
      .cfg_rst_n      (cfg_rst_n),
      .s_reg_wr       (s_reg_wr && !spy_hit),
      .s_reg_rd       (s_reg_rd && !spy_hit),
      .s_reg_addr     (s_reg_addr),
      .s_reg_wdata    (s_reg_wdata),
      .s_reg_strb     (s_reg_strb),
      .m_reg_rdata    (regs_rdata),
      .m_reg_ready    (regs_ready),
      .cfg_commit_req (cfg_commit_req),
      .m_commit_ack   (m_commit_ack),
      .cnt_clear      (cnt_clear),
      .cfg_epoch      (cfg_epoch),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .cfg_jet0       (m_jet_cfg0),
      .cfg_jet1       (m_jet_cfg1),
      .cfg_tau0       (m_tau_cfg0),
      .cfg_tau1       (m_tau_cfg1),
      .ev_event       (regs_event),
      .ev_flagged     (regs_flagged),
      .ev_overrun     (regs_overrun),
      .ev_link_valid  (regs_link_valid),
      .ev_link_crc    (regs_link_crc),
      .ev_link_framing(regs_link_framing),
      .ev_link_id     (regs_link_id),
      .ev_drops_valid (regs_drops_valid),
      .ev_drops       (rpt_drops),
      .ev_late_drops  (rpt_late_drops)
  );

endmodule
