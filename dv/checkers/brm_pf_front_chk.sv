`default_nettype none
`include "brm_defs.vh"

// Bound checks of the pipeline front
module brm_pf_front_chk (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               load_start,
    input logic [                        1:0] load_slot,
    input logic [             `BRM_CTX_W-1:0] load_ctx,
    input logic                               load_epoch,
    input logic                               m_start,
    input logic [                        5:0] m_tok,
    input logic [`BRM_N_CAND*`BRM_CAND_W-1:0] m_cand,
    input logic                               load_zpv_valid
);

  localparam int N_TRK = `BRM_CAP_TRK;
  localparam int N_CAND = `BRM_N_CAND;
  localparam int CAND_W = `BRM_CAND_W;
  localparam int LATENCY = `BRM_L_LOAD + `BRM_L_LINK + `BRM_L_PF;
  localparam int PERIOD = `BRM_SLOT_PERIOD;

  // Track candidates are charged types, cluster candidates neutral ones
  // with no charge, z0 or primary bit, and an empty slot is all zero
  function automatic logic cands_sane(logic [N_CAND*CAND_W-1:0] cand);
    for (int i = 0; i < N_CAND; i++) begin
      logic [CAND_W-1:0] rec = cand[CAND_W*i+:CAND_W];
      logic [2:0] kind = rec[`BRM_CAND_TYPE];
      if (!rec[`BRM_CAND_VALID]) begin
        if (rec != '0) return 1'b0;
      end else if (i < N_TRK) begin
        if (kind != `BRM_TYPE_CHARGED && kind != `BRM_TYPE_ELECTRON && kind != `BRM_TYPE_MUON)
          return 1'b0;
      end else begin
        if (kind != `BRM_TYPE_NEUTRAL && kind != `BRM_TYPE_PHOTON) return 1'b0;
        if (rec[`BRM_CAND_CHARGE] || rec[`BRM_CAND_Z0] != '0 || rec[`BRM_CAND_PRIMARY]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic has_type(logic [N_CAND*CAND_W-1:0] cand, logic [2:0] kind);
    for (int i = 0; i < N_CAND; i++) begin
      logic [CAND_W-1:0] rec = cand[CAND_W*i+:CAND_W];
      if (rec[`BRM_CAND_VALID] && rec[`BRM_CAND_TYPE] == kind) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Charged candidates by their vertex association
  function automatic logic has_charged(logic [N_CAND*CAND_W-1:0] cand, logic primary);
    for (int i = 0; i < N_TRK; i++) begin
      logic [CAND_W-1:0] rec = cand[CAND_W*i+:CAND_W];
      if (rec[`BRM_CAND_VALID] && rec[`BRM_CAND_TYPE] == `BRM_TYPE_CHARGED &&
          rec[`BRM_CAND_PRIMARY] == primary)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Cycles since the last load and since reset, saturating
  int unsigned since_load;
  int unsigned since_reset;
  logic        loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_load  <= 0;
      since_reset <= 0;
      loaded      <= 1'b0;
    end else begin
      if (since_reset < 1000) since_reset <= since_reset + 1;
      if (load_start) begin
        since_load <= 1;
        loaded     <= 1'b1;
      end else if (since_load < 1000) begin
        since_load <= since_load + 1;
      end
    end
  end

  a_load_slot :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> load_slot < 2'd3)
  else $error("load of slot %0d, which does not exist", load_slot);

  a_load_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) load_start && loaded |-> since_load >= PERIOD)
  else $error("load %0d cycles after the previous one", since_load);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset > LATENCY |-> m_start == $past(
      load_start, LATENCY
  ))
  else $error("front output start not %0d cycles after its load", LATENCY);

  a_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_start && since_reset > LATENCY |-> m_tok == $past(
      {load_epoch, load_ctx, load_slot}, LATENCY
  ))
  else $error("front token %h does not match its load", m_tok);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) !m_start && since_reset > 1 |-> $stable(
      m_tok
  ) && $stable(
      m_cand
  ))
  else $error("front output changed between starts");

  a_cands_sane :
  assert property (@(posedge clk) disable iff (!rst_n) m_start |-> cands_sane(m_cand))
  else $error("front candidate record breaks the type rules");

  // Cover points
  c_pf_electron :
  cover property (@(posedge clk) disable iff (!rst_n) m_start && has_type(m_cand, `BRM_TYPE_ELECTRON));

  c_pf_muon :
  cover property (@(posedge clk) disable iff (!rst_n) m_start && has_type(m_cand, `BRM_TYPE_MUON));

  c_pf_neutral :
  cover property (@(posedge clk) disable iff (!rst_n) m_start && has_type(m_cand, `BRM_TYPE_NEUTRAL));

  c_pf_photon :
  cover property (@(posedge clk) disable iff (!rst_n) m_start && has_type(m_cand, `BRM_TYPE_PHOTON));

  c_vertex_primary :
  cover property (@(posedge clk) disable iff (!rst_n) m_start && has_charged(m_cand, 1'b1));

  c_vertex_pileup :
  cover property (@(posedge clk) disable iff (!rst_n) m_start && has_charged(m_cand, 1'b0));

  c_vertex_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) load_start && !load_zpv_valid);

endmodule

bind brm_pf_front brm_pf_front_chk u_pf_front_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .load_start    (load_start),
    .load_slot     (load_slot),
    .load_ctx      (load_ctx),
    .load_epoch    (load_epoch),
    .m_start       (m_start),
    .m_tok         (m_tok),
    .m_cand        (m_cand),
    .load_zpv_valid(load_zpv_valid)
);
`default_nettype wire
