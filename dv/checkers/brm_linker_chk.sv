`default_nettype none
`include "brm_defs.vh"

// Bound checks of the linker
module brm_linker_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_start,
    input logic [               5:0] in_tok,
    input logic [  `BRM_CAP_TRK-1:0] s_trk_valid,
    input logic [  `BRM_CAP_CLU-1:0] s_clu_valid,
    input logic [   `BRM_CAP_MU-1:0] s_mu_valid,
    input logic                      out_start,
    input logic [               5:0] out_tok,
    input logic [  `BRM_CAP_TRK-1:0] m_trk_valid,
    input logic [  `BRM_CAP_CLU-1:0] m_clu_valid,
    input logic [  `BRM_CAP_TRK-1:0] m_trk_mu_linked,
    input logic [  `BRM_CAP_TRK-1:0] m_trk_clu_linked,
    input logic [`BRM_CAP_TRK*4-1:0] m_trk_clu_index
);

  localparam int N_TRK = `BRM_CAP_TRK;
  localparam int LATENCY = `BRM_L_LINK;
  localparam int PERIOD = `BRM_SLOT_PERIOD;

  function automatic logic links_sane(
      logic [N_TRK-1:0] trk_valid, logic [`BRM_CAP_CLU-1:0] clu_valid, logic [N_TRK-1:0] mu_linked,
      logic [N_TRK-1:0] clu_linked, logic [N_TRK*4-1:0] clu_index);
    for (int t = 0; t < N_TRK; t++) begin
      if (mu_linked[t] && !trk_valid[t]) return 1'b0;
      if (clu_linked[t] && (mu_linked[t] || !trk_valid[t] || !clu_valid[clu_index[4*t+:4]]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic cluster_shared(logic [N_TRK-1:0] clu_linked,
                                          logic [N_TRK*4-1:0] clu_index);
    for (int t = 0; t < N_TRK; t++)
    for (int u = t + 1; u < N_TRK; u++)
    if (clu_linked[t] && clu_linked[u] && clu_index[4*t+:4] == clu_index[4*u+:4]) return 1'b1;
    return 1'b0;
  endfunction

  // Cycles since the last start and since reset, saturating
  int unsigned since_start;
  int unsigned since_reset;
  logic        started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= 0;
      since_reset <= 0;
      started     <= 1'b0;
    end else begin
      if (since_reset < 1000) since_reset <= since_reset + 1;
      if (in_start) begin
        since_start <= 1;
        started     <= 1'b1;
      end else if (since_start < 1000) begin
        since_start <= since_start + 1;
      end
    end
  end

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_start && started |-> since_start >= PERIOD)
  else $error("linker start %0d cycles after the previous one", since_start);

  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !in_start && since_start < PERIOD |->
      $stable(
      in_tok
  ) && $stable(
      s_trk_valid
  ) && $stable(
      s_clu_valid
  ) && $stable(
      s_mu_valid
  ))
  else $error("linker input changed inside its window");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset > LATENCY |-> out_start == $past(
      in_start, LATENCY
  ))
  else $error("linker output start not %0d cycles after its start", LATENCY);

  a_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_start && since_reset > LATENCY |-> out_tok == $past(
      in_tok, LATENCY
  ))
  else $error("linker token %h does not match its start", out_tok);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) !out_start && since_reset > 1 |-> $stable(
      out_tok
  ) && $stable(
      m_trk_valid
  ) && $stable(
      m_clu_valid
  ) && $stable(
      m_trk_mu_linked
  ) && $stable(
      m_trk_clu_linked
  ) && $stable(
      m_trk_clu_index
  ))
  else $error("linker output changed between starts");

  a_links_sane :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> links_sane(
      m_trk_valid, m_clu_valid, m_trk_mu_linked, m_trk_clu_linked, m_trk_clu_index
  ))
  else $error("linker result links an invalid object or a muon-linked track");

  // Cover points
  c_linker_cluster_link :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && m_trk_clu_linked != '0);

  c_linker_muon_link :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && m_trk_mu_linked != '0);

  c_linker_cluster_shared :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && cluster_shared(
      m_trk_clu_linked, m_trk_clu_index
  ));

  c_linker_full_region :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && (&m_trk_valid) && (&m_clu_valid));

endmodule

bind brm_linker brm_linker_chk u_linker_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_start        (in_start),
    .in_tok          (in_tok),
    .s_trk_valid     (s_trk_valid),
    .s_clu_valid     (s_clu_valid),
    .s_mu_valid      (s_mu_valid),
    .out_start       (out_start),
    .out_tok         (out_tok),
    .m_trk_valid     (m_trk_valid),
    .m_clu_valid     (m_clu_valid),
    .m_trk_mu_linked (m_trk_mu_linked),
    .m_trk_clu_linked(m_trk_clu_linked),
    .m_trk_clu_index (m_trk_clu_index)
);
`default_nettype wire
