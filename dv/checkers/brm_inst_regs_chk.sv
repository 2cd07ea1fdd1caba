// Commit and active-bank checks for brm_inst_regs
`include "brm_defs.vh"
module brm_inst_regs_chk (
    input logic                  clk,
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
