`default_nettype none
// Commit and active-bank checks for brm_inst_regs
`include "brm_defs.vh"
module brm_inst_regs_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  presetn,
    input logic                  cfg_rst_n,
    input logic                  cfg_commit_req,
    input logic                  m_commit_ack,
    input logic                  cfg_epoch,
    input logic [`BRM_CFG_W-1:0] cfg_bank0,
    input logic [`BRM_CFG_W-1:0] cfg_bank1,
    input logic                  ack_reg,
    input logic                  drain_reg,
    input logic                  cnt_clear,
    input logic                  ev_event,
    input logic [          31:0] events_count
);

  localparam int Drain = `BRM_COMMIT_DRAIN;
  localparam int CountW = 9;

  // The drain is counted from the last copy made outside reset, and a
  // datapath reset ends it early. Each bank also counts the cycles since an
  // event of its parity could last have started.
  logic              reset_seen = 1'b0;
  logic              checking;
  logic              epoch_q;
  logic              rst_n_q;
  logic              cfg_rst_n_q;
  logic [CountW-1:0] since_copy_reg;
  logic [CountW-1:0] age_reg           [2];
  logic              copied;
  logic [CountW-1:0] since_copy;
  logic              ready;
  logic [       1:0] free;

  assign checking = reset_seen && cfg_rst_n;
  assign copied = cfg_rst_n_q && (cfg_epoch != epoch_q);
  assign since_copy = copied ? (rst_n_q ? CountW'(1) : CountW'(Drain)) : since_copy_reg;
  assign ready = since_copy >= CountW'(Drain);
  assign free[0] = cfg_epoch && (age_reg[0] >= CountW'(Drain - 1));
  assign free[1] = !cfg_epoch && (age_reg[1] >= CountW'(Drain - 1));

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    epoch_q     <= cfg_epoch;
    rst_n_q     <= rst_n;
    cfg_rst_n_q <= cfg_rst_n;

    if (!rst_n) since_copy_reg <= CountW'(Drain);
    else if (since_copy < CountW'(Drain)) since_copy_reg <= since_copy + 1'b1;
    else since_copy_reg <= since_copy;

    for (int x = 0; x < 2; x++)
    if (!rst_n) age_reg[x] <= CountW'(Drain);
    else if (cfg_epoch == x[0]) age_reg[x] <= '0;
    else if (age_reg[x] < CountW'(Drain)) age_reg[x] <= age_reg[x] + 1'b1;
  end

  // A bank is written only when no event of its parity is in flight
  a_bank0_free :
  assert property (@(posedge clk) disable iff (!reset_seen) cfg_rst_n && !free[0] |=> $stable(
      cfg_bank0
  ))
  else $error("bank 0 written while an event of its epoch can read it");

  a_bank1_free :
  assert property (@(posedge clk) disable iff (!reset_seen) cfg_rst_n && !free[1] |=> $stable(
      cfg_bank1
  ))
  else $error("bank 1 written while an event of its epoch can read it");

  // The copy cycle is the later of the request and the end of the drain
  a_copy_allowed :
  assert property (@(posedge clk) disable iff (!reset_seen)
      cfg_rst_n && !(cfg_commit_req && !m_commit_ack && presetn && ready) |=> $stable(
      cfg_epoch
  ))
  else $error("copy before the request or the drain allows it");

  a_copy_on_time :
  assert property (@(posedge clk) disable iff (!reset_seen)
      cfg_rst_n && cfg_commit_req && !m_commit_ack && presetn && ready |=> $changed(
      cfg_epoch
  ))
  else $error("copy later than the request and the drain allow");

  a_ack_after_copy :
  assert property (@(posedge clk) disable iff (!checking) cfg_rst_n_q |-> ($rose(
      m_commit_ack
  ) == (copied && cfg_commit_req)))
  else $error("acknowledge not in the cycle after the copy");

  a_ack_needs_req :
  assert property (@(posedge clk) m_commit_ack |-> cfg_commit_req)
  else $error("acknowledge without a request");

  // Outside cfg_rst_n the epoch moves exactly when the acknowledge rises
  a_epoch_with_ack :
  assert property (@(posedge clk) disable iff (!cfg_rst_n) $past(
      cfg_rst_n
  ) |-> ((cfg_epoch != $past(
      cfg_epoch
  )) == $rose(
      ack_reg
  )))
  else $error("epoch changed without a copy, or a copy without an epoch change");

  a_copy_drained :
  assert property (@(posedge clk) disable iff (!cfg_rst_n) $past(
      cfg_rst_n
  ) && (cfg_epoch != $past(
      cfg_epoch
  )) |-> $past(
      !drain_reg
  ))
  else $error("copy before the drain counter reached zero");

  // Only the bank of the new parity is written, and only at a copy
  a_banks_stable :
  assert property (@(posedge clk) disable iff (!cfg_rst_n) $past(
      cfg_rst_n
  ) && $stable(
      cfg_epoch
  ) |-> $stable(
      cfg_bank0
  ) && $stable(
      cfg_bank1
  ))
  else $error("active bank changed without a commit");

  a_old_bank_kept :
  assert property (@(posedge clk) disable iff (!cfg_rst_n) $past(
      cfg_rst_n
  ) && (cfg_epoch != $past(
      cfg_epoch
  )) |-> (cfg_epoch ? $stable(
      cfg_bank0
  ) : $stable(
      cfg_bank1
  )))
  else $error("commit wrote the bank still in use");

  // Cover points
  c_commit_copy :
  cover property (@(posedge clk) disable iff (!cfg_rst_n) cfg_commit_req && !ack_reg ##1 ack_reg);

  c_commit_waits_drain :
  cover property (@(posedge clk) disable iff (!cfg_rst_n) cfg_commit_req && !ack_reg && drain_reg);

  c_config_defaults :
  cover property (@(posedge clk) !cfg_rst_n);

  c_counter_saturated :
  cover property (@(posedge clk) ev_event && !cnt_clear && events_count == '1);

  c_counter_cleared :
  cover property (@(posedge clk) cnt_clear && events_count != '0);

endmodule

bind brm_inst_regs brm_inst_regs_chk u_brm_inst_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .presetn       (presetn),
    .cfg_rst_n     (cfg_rst_n),
    .cfg_commit_req(cfg_commit_req),
    .m_commit_ack  (m_commit_ack),
    .cfg_epoch     (cfg_epoch),
    .cfg_bank0     (cfg_bank0),
    .cfg_bank1     (cfg_bank1),
    .ack_reg       (ack_reg),
    .drain_reg     (drain_reg),
    .cnt_clear     (cnt_clear),
    .ev_event      (ev_event),
    .events_count  (u_events.count_reg)
);
`default_nettype wire
