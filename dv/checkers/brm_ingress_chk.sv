`default_nettype none
// Ingress queue and credit bounds of one link
module brm_ingress_chk #(
    parameter int DEPTH     = 42,
    parameter int COUNT_W   = 6,
    parameter int N_REGIONS = 18,
    parameter int XP_DEPTH  = 4,
    parameter int CREDIT_W  = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_obj_valid,
    input logic                          s_eoe,
    input logic [           COUNT_W-1:0] count_reg,
    input logic [         N_REGIONS-1:0] send,
    input logic [         N_REGIONS-1:0] sent_reg,
    input logic [         N_REGIONS-1:0] return_reg,
    input logic [N_REGIONS*CREDIT_W-1:0] credit_reg,
    input logic [         N_REGIONS-1:0] s_obj_mask
);

  localparam int Bands = 3;
  localparam int Backlog = 16;
  localparam int BacklogW = COUNT_W + 1;

  one_item_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_obj_valid && s_eoe));

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (s_obj_valid || s_eoe) |-> (count_reg < DEPTH))
  else $error("ingress queue overflow");

  for (genvar r = 0; r < N_REGIONS; r++) begin : g_region
    wire  [CREDIT_W-1:0] credit = credit_reg[r*CREDIT_W+:CREDIT_W];

    // Accepted for this region, not yet sent to its crosspoint
    logic [BacklogW-1:0] backlog_reg;

    always_ff @(posedge clk) begin
      if (!rst_n) backlog_reg <= '0;
      else
        backlog_reg <= backlog_reg + BacklogW'((s_obj_valid && s_obj_mask[r]) || s_eoe) -
            BacklogW'(send[r]);
    end

    send_once :
    assert property (@(posedge clk) disable iff (!rst_n) send[r] |-> !sent_reg[r])
    else $error("head sent twice to region %0d", r);

    backlog_in_queue :
    assert property (@(posedge clk) disable iff (!rst_n) backlog_reg <= BacklogW'(count_reg))
    else $error("region %0d has %0d items owed with %0d queued", r, backlog_reg, count_reg);

    credit_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) credit <= XP_DEPTH)
    else $error("credit %0d above depth in region %0d", credit, r);

    send_needs_credit :
    assert property (@(posedge clk) disable iff (!rst_n) send[r] |-> (credit != 0))
    else $error("send without credit in region %0d", r);

    return_below_depth :
    assert property (@(posedge clk) disable iff (!rst_n) (return_reg[r] && !send[r]) |-> (credit < XP_DEPTH))
    else $error("credit return above depth in region %0d", r);
  end

  // Cover points
  c_ingress_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) count_reg >= COUNT_W'(Backlog));

  c_object_four_regions :
  cover property (@(posedge clk) disable iff (!rst_n) s_obj_valid && $countones(s_obj_mask) == 4);

  c_object_corner_phi_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) s_obj_valid && $countones(
      s_obj_mask
  ) == 4 && s_obj_mask[Bands-1:0] != '0 && s_obj_mask[N_REGIONS-1-:Bands] != '0);

endmodule

bind brm_ingress brm_ingress_chk #(
    .DEPTH    (DEPTH),
    .COUNT_W  (COUNT_W),
    .N_REGIONS(N_REGIONS),
    .XP_DEPTH (XP_DEPTH),
    .CREDIT_W (CREDIT_W)
) u_ingress_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_obj_valid(s_obj_valid),
    .s_eoe      (s_eoe),
    .count_reg  (count_reg),
    .send       (send),
    .sent_reg   (sent_reg),
    .return_reg (return_reg),
    .credit_reg (credit_reg),
    .s_obj_mask (s_obj_mask)
);
`default_nettype wire
