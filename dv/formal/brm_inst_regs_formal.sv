`default_nettype none
// Configuration epoch proof harness for brm_inst_regs
`include "brm_defs.vh"

module brm_inst_regs_formal (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    presetn,
    input logic                                    cfg_rst_n,
    input logic                                    s_reg_wr,
    input logic                                    s_reg_rd,
    input logic [             `BRM_REG_ADDR_W-1:0] s_reg_addr,
    input logic [                            31:0] s_reg_wdata,
    input logic [                             3:0] s_reg_strb,
    input logic                                    cfg_commit_req,
    input logic                                    cnt_clear,
    input logic                                    ev_event,
    input logic                                    ev_flagged,
    input logic                                    ev_overrun,
    input logic                                    ev_link_valid,
    input logic [                `BRM_N_LINKS-1:0] ev_link_crc,
    input logic [                `BRM_N_LINKS-1:0] ev_link_framing,
    input logic [                `BRM_N_LINKS-1:0] ev_link_id,
    input logic                                    ev_drops_valid,
    input logic [`BRM_N_REGIONS*3*`BRM_DROP_W-1:0] ev_drops,
    input logic [`BRM_N_REGIONS*3*`BRM_LATE_W-1:0] ev_late_drops,
    input logic [                            10:0] bit_index
);

  localparam int Drain = `BRM_COMMIT_DRAIN;
  localparam int CountW = 9;

  logic [          31:0] reg_rdata;
  logic                  reg_ready;
  logic                  commit_ack;
  logic                  epoch;
  logic [`BRM_CFG_W-1:0] bank0;
  logic [`BRM_CFG_W-1:0] bank1;

  brm_inst_regs dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_rst_n     (rst_n),
      .presetn        (presetn),
      .cfg_rst_n      (cfg_rst_n),
      .s_reg_wr       (s_reg_wr),
      .s_reg_rd       (s_reg_rd),
      .s_reg_addr     (s_reg_addr),
      .s_reg_wdata    (s_reg_wdata),
      .s_reg_strb     (s_reg_strb),
      .m_reg_rdata    (reg_rdata),
      .m_reg_ready    (reg_ready),
      .cfg_commit_req (cfg_commit_req),
      .m_commit_ack   (commit_ack),
      .cnt_clear      (cnt_clear),
      .cfg_epoch      (epoch),
      .cfg_bank0      (bank0),
      .cfg_bank1      (bank1),
      .ev_event       (ev_event),
      .ev_flagged     (ev_flagged),
      .ev_overrun     (ev_overrun),
      .ev_link_valid  (ev_link_valid),
      .ev_link_crc    (ev_link_crc),
      .ev_link_framing(ev_link_framing),
      .ev_link_id     (ev_link_id),
      .ev_drops_valid (ev_drops_valid),
      .ev_drops       (ev_drops),
      .ev_late_drops  (ev_late_drops)
  );

  // One cycle of history
  logic started = 1'b0;
  logic epoch_q;
  logic cfg_rst_n_q;
  logic rst_n_q;
  logic presetn_q;
  logic commit_req_q;
  logic commit_ack_q;
  logic ready_q;
  logic [1:0] bank_bit_q;
  logic [1:0] free_q;
  logic [10:0] bit_index_q;

  // Any one bank bit stands for all of them
  logic [1:0] bank_bit;
  assign bank_bit = {bank1[bit_index], bank0[bit_index]};

  // A copy shows one cycle later as an epoch change
  logic copied;
  assign copied = started && cfg_rst_n_q && (epoch != epoch_q);

  // Drain model, in cycles since the last copy made outside reset. A datapath
  // reset ends the drain from the next cycle on.
  logic [CountW-1:0] since_copy_reg;
  logic [CountW-1:0] since_copy;
  logic              ready;

  assign since_copy = copied ? (rst_n_q ? CountW'(1) : CountW'(Drain)) : since_copy_reg;
  assign ready = since_copy >= CountW'(Drain);

  // Cycles since an event of each parity could last have started
  logic [CountW-1:0] age_reg[2];
  logic [1:0] free;

  for (genvar x = 0; x < 2; x++) begin : g_parity
    assign free[x] = (epoch != x[0]) && (age_reg[x] >= CountW'(Drain - 1));
  end

  always_ff @(posedge clk) begin
    started      <= 1'b1;
    epoch_q      <= epoch;
    cfg_rst_n_q  <= cfg_rst_n;
    rst_n_q      <= rst_n;
    presetn_q    <= presetn;
    commit_req_q <= cfg_commit_req;
    commit_ack_q <= commit_ack;
    ready_q      <= ready;
    bank_bit_q   <= bank_bit;
    free_q       <= free;
    bit_index_q  <= bit_index;

    if (!rst_n) since_copy_reg <= CountW'(Drain);
    else if (since_copy < CountW'(Drain)) since_copy_reg <= since_copy + 1'b1;
    else since_copy_reg <= since_copy;

    for (int x = 0; x < 2; x++)
    if (!rst_n) age_reg[x] <= CountW'(Drain);
    else if (epoch == x[0]) age_reg[x] <= '0;
    else if (age_reg[x] < CountW'(Drain)) age_reg[x] <= age_reg[x] + 1'b1;
  end

  // Environment. Both chip resets start low. cfg_rst_n is low only while
  // s_apb_presetn is low, and the instance sees the chip reset a cycle later,
  // so rst_n follows a low cfg_rst_n. The CSR holds COMMIT until this instance has
  // acknowledged, or drops it with s_apb_presetn. The instance reset, the
  // register bus, the counter clear and the event reports are free.
  always_comb begin
    if (!started) assume (!cfg_rst_n && !presetn && !rst_n);
    if (!cfg_rst_n) assume (!presetn);
    if (started && !cfg_rst_n_q) assume (!rst_n);
    if (started) assume (bit_index == bit_index_q);
    assume (bit_index < `BRM_CFG_W);
    if (started && commit_req_q && !cfg_commit_req) assume (commit_ack_q || !presetn || !presetn_q);
  end

  always_comb begin
    if (started && cfg_rst_n_q) begin
      // A bank is written only when no event of its parity is in flight
      for (int x = 0; x < 2; x++) if (bank_bit[x] != bank_bit_q[x]) assert (free_q[x]);

      // No copy before the request and the drain allow it
      if (copied) assert (commit_req_q && !commit_ack_q && presetn_q && ready_q);

      // The copy is not later than both allow
      if (commit_req_q && !commit_ack_q && presetn_q && ready_q) assert (copied);

      // The acknowledge rises in the cycle after the copy
      assert ((commit_ack && !commit_ack_q) == (copied && cfg_commit_req));
    end
    if (commit_ack) assert (cfg_commit_req);
  end

  // Induction lemmas tying the drain model and the bank ages to the unit
  always_comb begin
    if (started) begin
      assert (since_copy_reg >= CountW'(1) && since_copy_reg <= CountW'(Drain));
      assert (age_reg[0] <= CountW'(Drain) && age_reg[1] <= CountW'(Drain));
      assert (dut.drain_reg == !ready);
      if (dut.drain_reg) assert (dut.drain_count_reg == CountW'(Drain) - since_copy);
      if (cfg_rst_n_q) begin
        if (ready)
          assert (age_reg[!epoch] >= CountW'(Drain - 1));
          else assert (age_reg[!epoch] == since_copy - 1'b1);
      end
      if (dut.ack_reg) assert (commit_req_q && presetn_q);
    end
  end

endmodule
`default_nettype wire
