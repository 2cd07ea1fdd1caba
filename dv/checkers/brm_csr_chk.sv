`default_nettype none
// APB4 protocol and register-bus checks for brm_csr
module brm_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        presetn,
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic [ 5:0] m_reg_wr,
    input logic [ 5:0] m_reg_rd,
    input logic [11:0] m_reg_addr,
    input logic [ 5:0] s_reg_ready,
    input logic        m_commit_req,
    input logic [ 5:0] s_commit_ack
);

  // Slave responses only in the access phase
  a_pready_access :
  assert property (@(posedge clk) disable iff (!presetn) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!presetn) pslverr |-> psel && penable && pready)
  else $error("PSLVERR outside the last access cycle");

  a_error_data_zero :
  assert property (@(posedge clk) disable iff (!presetn) pslverr |-> prdata == 32'd0)
  else $error("PRDATA not zero with PSLVERR");

  // Setup then access, stable until PREADY
  a_transfer_stable :
  assert property (@(posedge clk) disable iff (!presetn)
      psel && !(penable && pready) |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("APB transfer changed before PREADY");

  // Register bus
  a_write_broadcast :
  assert property (@(posedge clk) disable iff (!presetn) $onehot0(m_reg_wr) || m_reg_wr == 6'h3f)
  else $error("register-bus write neither to every instance nor to one");

  a_read_one :
  assert property (@(posedge clk) disable iff (!presetn) $onehot0(
      m_reg_rd
  ) && !(|m_reg_wr && |m_reg_rd))
  else $error("more than one register-bus access");

  a_write_no_commit :
  assert property (@(posedge clk) disable iff (!presetn) &m_reg_wr |-> !m_commit_req)
  else $error("configuration write while COMMIT pending");

  a_commit_ends_acked :
  assert property (@(posedge clk) disable iff (!presetn) $fell(
      m_commit_req
  ) && $past(
      presetn
  ) |-> $past(
      &s_commit_ack
  ))
  else $error("COMMIT cleared without every acknowledge");

  // Spy answers left open by s_apb_presetn. The spy is reset by rst_n alone,
  // so its answer to an access that s_apb_presetn cut short still arrives.
  logic [5:0] spy_waiting;
  logic [5:0] spy_abandoned;
  wire  [5:0] spy_strobe = (m_reg_wr | m_reg_rd) & {6{m_reg_addr[11:8] == 4'hC}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spy_waiting   <= '0;
      spy_abandoned <= '0;
    end else begin
      spy_waiting <= ((spy_waiting & ~s_reg_ready) | spy_strobe) & {6{presetn}};
      spy_abandoned <= (spy_abandoned | ((spy_waiting | spy_strobe) & {6{!presetn}})) &
          ~s_reg_ready;
    end
  end

  a_abandoned_no_ready :
  assert property (@(posedge clk) disable iff (!presetn) |spy_abandoned |-> !pready)
  else $error("transfer completed before the spy answered an access cut short by s_apb_presetn");

  a_abandoned_no_strobe :
  assert property (@(posedge clk) disable iff (!presetn)
      |spy_abandoned |-> !(|m_reg_wr) && !(|m_reg_rd))
  else $error("register-bus access while the spy still owes an answer");

  // Cover points
  c_apb_wait_commit :
  cover property (@(posedge clk) disable iff (!presetn)
      psel && penable && !pready && pwrite && m_commit_req);

  c_apb_error :
  cover property (@(posedge clk) disable iff (!presetn) pslverr);

  c_apb_partial_strobe :
  cover property (@(posedge clk) disable iff (!presetn)
      psel && penable && pready && pwrite && !pslverr && pstrb != 4'hF && pstrb != 4'h0);

  c_config_broadcast :
  cover property (@(posedge clk) disable iff (!presetn) m_reg_wr == 6'h3F);

  c_commit_done :
  cover property (@(posedge clk) disable iff (!presetn) m_commit_req ##1 !m_commit_req);

  // The reset is the case, so no disable
  c_commit_abandoned :
  cover property (@(posedge clk) !presetn && m_commit_req);

  c_abandoned_answer_dropped :
  cover property (@(posedge clk) disable iff (!presetn)
      psel && penable && |(spy_abandoned & s_reg_ready));

endmodule

bind brm_csr brm_csr_chk u_brm_csr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .presetn     (presetn),
    .paddr       (s_apb_paddr),
    .psel        (s_apb_psel),
    .penable     (s_apb_penable),
    .pwrite      (s_apb_pwrite),
    .pwdata      (s_apb_pwdata),
    .pstrb       (s_apb_pstrb),
    .prdata      (s_apb_prdata),
    .pready      (s_apb_pready),
    .pslverr     (s_apb_pslverr),
    .m_reg_wr    (m_reg_wr),
    .m_reg_rd    (m_reg_rd),
    .m_reg_addr  (m_reg_addr),
    .s_reg_ready (s_reg_ready),
    .m_commit_req(m_commit_req),
    .s_commit_ack(s_commit_ack)
);
`default_nettype wire
