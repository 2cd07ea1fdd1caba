`default_nettype none
`timescale 1ns / 1ps
`include "brm_defs.vh"
// Gate-level reset from an all-X start for the receivers, event sequencer, spy and instance registers
module tb_xstart_inst_units;

  localparam integer ResetCycles = 10;
  localparam integer EventPeriod = 60;
  localparam integer WatchEvents = 3;
  localparam integer NObjLinks = `BRM_N_OBJ_LINKS;
  localparam integer NLinks = `BRM_N_LINKS;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  reg rst_n = 1'b0;
  reg cfg_rst_n = 1'b0;
  reg presetn = 1'b0;

  // Event sequencer
  wire cfg_epoch;
  wire rx_start;
  wire [`BRM_ID_W-1:0] rx_id;
  wire [`BRM_SLOT_W-1:0] rx_slot;
  wire rx_win_hdr;
  wire rx_win_evt;
  wire rx_deadline;
  wire ev_event;
  wire ev_link_valid;
  wire [NLinks-1:0] ev_link_crc;
  wire [NLinks-1:0] ev_link_framing;
  wire [NLinks-1:0] ev_link_id;
  wire rgn_close;
  wire ev_overrun;
  wire load_start;
  wire [1:0] load_slot;
  wire [2:0] load_pop;
  wire [`BRM_CTX_W-1:0] load_ctx;
  wire load_epoch;
  wire [`BRM_Z0_W-1:0] load_zpv;
  wire load_zpv_valid;
  wire out_start;
  wire [`BRM_CTX_W-1:0] out_ctx;
  wire [`BRM_ID_W-1:0] out_id;
  wire [`BRM_FLAGS_W-1:0] out_flags;
  wire ev_flagged;

  brm_event_seq u_event_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_evt_valid    (1'b0),
      .s_evt_id       ({`BRM_ID_W{1'b0}}),
      .s_evt_slot     ({`BRM_SLOT_W{1'b0}}),
      .s_evt_offset   ({`BRM_OFFSET_W{1'b0}}),
      .s_evt_advance  ({`BRM_OFFSET_W{1'b0}}),
      .cfg_epoch      (cfg_epoch),
      .rx_start       (rx_start),
      .rx_id          (rx_id),
      .rx_slot        (rx_slot),
      .rx_win_hdr     (rx_win_hdr),
      .rx_win_evt     (rx_win_evt),
      .rx_deadline    (rx_deadline),
      .rx_err_crc     ({NObjLinks{1'b0}}),
      .rx_err_framing ({NObjLinks{1'b0}}),
      .rx_err_id      ({NObjLinks{1'b0}}),
      .vtx_err_crc    (1'b0),
      .vtx_err_framing(1'b0),
      .vtx_err_id     (1'b0),
      .vtx_zpv        ({`BRM_Z0_W{1'b0}}),
      .vtx_zpv_valid  (1'b0),
      .ev_event       (ev_event),
      .ev_link_valid  (ev_link_valid),
      .ev_link_crc    (ev_link_crc),
      .ev_link_framing(ev_link_framing),
      .ev_link_id     (ev_link_id),
      .rgn_close      (rgn_close),
      .rpt_valid      (1'b0),
      .rpt_overrun    ({`BRM_N_REGIONS{1'b0}}),
      .rpt_truncated  (1'b0),
      .ev_overrun     (ev_overrun),
      .load_start     (load_start),
      .load_slot      (load_slot),
      .load_pop       (load_pop),
      .load_ctx       (load_ctx),
      .load_epoch     (load_epoch),
      .load_zpv       (load_zpv),
      .load_zpv_valid (load_zpv_valid),
      .out_start      (out_start),
      .out_ctx        (out_ctx),
      .out_id         (out_id),
      .out_flags      (out_flags),
      .ev_flagged     (ev_flagged)
  );

  // One object receiver and the vertex receiver, in their windows from the
  // sequencer with the links idle
  wire rx_obj_valid;
  wire [`BRM_PAYLOAD_W-1:0] rx_obj_data;
  wire [`BRM_POS_W-1:0] rx_obj_pos;
  wire rx_eoe;
  wire [2:0] rx_errors;
  wire [2:0] vtx_errors;
  wire [`BRM_Z0_W-1:0] vtx_zpv;
  wire vtx_zpv_valid;

  brm_link_rx u_link_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata ({`BRM_DATA_W{1'b0}}),
      .s_axis_tvalid(1'b0),
      .s_axis_tlast (1'b0),
      .rx_start     (rx_start),
      .rx_id        (rx_id),
      .rx_slot      (rx_slot),
      .rx_win_hdr   (rx_win_hdr),
      .rx_win_evt   (rx_win_evt),
      .rx_deadline  (rx_deadline),
      .m_obj_valid  (rx_obj_valid),
      .m_obj_data   (rx_obj_data),
      .m_obj_pos    (rx_obj_pos),
      .m_eoe        (rx_eoe),
      .m_err_crc    (rx_errors[0]),
      .m_err_framing(rx_errors[1]),
      .m_err_id     (rx_errors[2])
  );

  brm_vtx_rx u_vtx_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata ({`BRM_DATA_W{1'b0}}),
      .s_axis_tvalid(1'b0),
      .s_axis_tlast (1'b0),
      .rx_start     (rx_start),
      .rx_id        (rx_id),
      .rx_win_evt   (rx_win_evt),
      .rx_deadline  (rx_deadline),
      .m_err_crc    (vtx_errors[0]),
      .m_err_framing(vtx_errors[1]),
      .m_err_id     (vtx_errors[2]),
      .m_zpv        (vtx_zpv),
      .m_zpv_valid  (vtx_zpv_valid)
  );

  // Spy, with the live links idle
  wire [NObjLinks*`BRM_DATA_W-1:0] spy_obj_tdata;
  wire [NObjLinks-1:0] spy_obj_tvalid;
  wire [NObjLinks-1:0] spy_obj_tlast;
  wire [`BRM_DATA_W-1:0] spy_vtx_tdata;
  wire spy_vtx_tvalid;
  wire spy_vtx_tlast;
  wire [`BRM_ID_W-1:0] spy_rx_id;
  wire spy_playback;
  wire [31:0] spy_rdata;
  wire spy_ready;
  wire spy_error;

  brm_spy u_spy (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_evt_valid      (1'b0),
      .s_evt_id         ({`BRM_ID_W{1'b0}}),
      .s_evt_offset     ({`BRM_OFFSET_W{1'b0}}),
      .s_evt_advance    ({`BRM_OFFSET_W{1'b0}}),
      .s_axis_obj_tdata ({(NObjLinks * `BRM_DATA_W) {1'b0}}),
      .s_axis_obj_tvalid({NObjLinks{1'b0}}),
      .s_axis_obj_tlast ({NObjLinks{1'b0}}),
      .s_axis_vtx_tdata ({`BRM_DATA_W{1'b0}}),
      .s_axis_vtx_tvalid(1'b0),
      .s_axis_vtx_tlast (1'b0),
      .m_axis_obj_tdata (spy_obj_tdata),
      .m_axis_obj_tvalid(spy_obj_tvalid),
      .m_axis_obj_tlast (spy_obj_tlast),
      .m_axis_vtx_tdata (spy_vtx_tdata),
      .m_axis_vtx_tvalid(spy_vtx_tvalid),
      .m_axis_vtx_tlast (spy_vtx_tlast),
      .rx_id            ({`BRM_ID_W{1'b0}}),
      .m_rx_id          (spy_rx_id),
      .out_start        (1'b0),
      .m_out_playback   (spy_playback),
      .s_reg_wr         (1'b0),
      .s_reg_rd         (1'b0),
      .s_reg_addr       ({`BRM_REG_ADDR_W{1'b0}}),
      .s_reg_wdata      (32'd0),
      .s_reg_strb       (4'd0),
      .m_reg_rdata      (spy_rdata),
      .m_reg_ready      (spy_ready),
      .m_reg_error      (spy_error),
      .cnt_clear        (1'b0)
  );

  // Instance registers, with no events
  wire [31:0] regs_rdata;
  wire regs_ready;
  wire commit_ack;
  wire [`BRM_CFG_W-1:0] cfg_bank0;
  wire [`BRM_CFG_W-1:0] cfg_bank1;

  brm_inst_regs u_inst_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_rst_n     (rst_n),
      .presetn        (presetn),
      .cfg_rst_n      (cfg_rst_n),
      .s_reg_wr       (1'b0),
      .s_reg_rd       (1'b0),
      .s_reg_addr     ({`BRM_REG_ADDR_W{1'b0}}),
      .s_reg_wdata    (32'd0),
      .s_reg_strb     (4'd0),
      .m_reg_rdata    (regs_rdata),
      .m_reg_ready    (regs_ready),
      .cfg_commit_req (1'b0),
      .m_commit_ack   (commit_ack),
      .cnt_clear      (1'b0),
      .cfg_epoch      (cfg_epoch),
      .cfg_bank0      (cfg_bank0),
      .cfg_bank1      (cfg_bank1),
      .ev_event       (1'b0),
      .ev_flagged     (1'b0),
      .ev_overrun     (1'b0),
      .ev_link_valid  (1'b0),
      .ev_link_crc    ({NLinks{1'b0}}),
      .ev_link_framing({NLinks{1'b0}}),
      .ev_link_id     ({NLinks{1'b0}}),
      .ev_drops_valid (1'b0),
      .ev_drops       ({(`BRM_N_REGIONS * 3 * `BRM_DROP_W) {1'b0}}),
      .ev_late_drops  ({(`BRM_N_REGIONS * 3 * `BRM_LATE_W) {1'b0}})
  );

  // Control outputs: the strobes and windows of the sequencer, the object,
  // end-of-event, error and vertex strobes of the receivers, the TVALID and
  // TLAST of the spy's links and its playback flag, the register handshakes,
  // and the configuration, which loads its defaults while all three resets
  // are low. Ids, slots, contexts, error bits and flags that travel with a
  // strobe are data.
  wire [14:0] sequencer_controls = {
    rx_start,
    rx_win_hdr,
    rx_win_evt,
    rx_deadline,
    ev_event,
    ev_link_valid,
    rgn_close,
    ev_overrun,
    load_start,
    load_pop,
    load_zpv_valid,
    out_start,
    ev_flagged
  };
  wire [8:0] receiver_controls = {rx_obj_valid, rx_eoe, rx_errors, vtx_errors, vtx_zpv_valid};
  wire [2*NObjLinks+5-1:0] spy_controls = {
    spy_obj_tvalid, spy_obj_tlast, spy_vtx_tvalid, spy_vtx_tlast, spy_playback, spy_ready, spy_error
  };
  wire [3+2*`BRM_CFG_W-1:0] regs_controls = {regs_ready, commit_ack, cfg_epoch, cfg_bank0, cfg_bank1};

  integer cycle;
  integer failures;

  task check;
    input [8*16-1:0] phase;
    begin
      if (^{sequencer_controls, receiver_controls, spy_controls, regs_controls} === 1'bx) begin
        failures = failures + 1;
        if (failures <= 10)
          $display("FAIL %0s cycle %0d: sequencer %b receivers %b spy %b registers %b (configuration %0s)",
                   phase, cycle, sequencer_controls, receiver_controls, spy_controls,
                   regs_controls[2*`BRM_CFG_W+:3],
                   (^{cfg_bank0, cfg_bank1} === 1'bx) ? "with X" : "known");
      end
    end
  endtask

  initial begin
    failures = 0;
    cycle = 0;

    // All three resets held low together, inputs idle
    repeat (ResetCycles) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    #0.5 check("end of reset");

    @(negedge clk);
    rst_n = 1'b1;
    cfg_rst_n = 1'b1;
    presetn = 1'b1;

    repeat (WatchEvents * EventPeriod) begin
      @(posedge clk);
      cycle = cycle + 1;
      #0.5 check("after reset");
    end

    if (failures == 0)
      $display("TEST PASSED xstart: %0d control bits known at the end of %0d reset cycles and for %0d cycles after",
               $bits(sequencer_controls) + $bits(receiver_controls) + $bits(spy_controls) +
                   $bits(regs_controls), ResetCycles,
               WatchEvents * EventPeriod);
    else $display("TEST FAILED xstart: %0d samples with X or Z", failures);
    $finish;
  end

endmodule
`default_nettype wire
