`default_nettype none
`include "brm_defs.vh"

// Accuracy dump of one region pipeline
module brm_pu_monitor #(
    parameter int SECTOR = 0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                load_start,
    input logic [                         1:0] load_slot,
    input logic [              `BRM_CTX_W-1:0] load_ctx,
    input logic                                out_start,
    input logic [               `BRM_ID_W-1:0] out_id,
    input logic                                link_start,
    input logic [                         5:0] link_tok,
    input logic [`BRM_CAP_TRK*`BRM_ROBJ_W-1:0] link_trk,
    input logic [`BRM_CAP_CLU*`BRM_ROBJ_W-1:0] link_clu,
    input logic [            `BRM_CAP_TRK-1:0] link_trk_valid,
    input logic [            `BRM_CAP_CLU-1:0] link_clu_valid,
    input logic [            `BRM_CAP_TRK-1:0] link_trk_primary,
    input logic [            `BRM_CAP_TRK-1:0] link_trk_mu_linked,
    input logic [            `BRM_CAP_TRK-1:0] link_trk_clu_linked,
    input logic [          `BRM_CAP_TRK*4-1:0] link_trk_clu_index,
    input logic                                weight_start,
    input logic [                         5:0] weight_tok,
    input logic [`BRM_N_CAND*`BRM_WCAND_W-1:0] weight_cand
);

  localparam int N_TRK = `BRM_CAP_TRK;
  localparam int N_CLU = `BRM_CAP_CLU;
  localparam int N_CTX = `BRM_N_CTX;
  localparam int ROBJ_W = `BRM_ROBJ_W;
  localparam int WCAND_W = `BRM_WCAND_W;

  int fd = 0;
  int loads = 0;
  int outs = 0;
  int ctx_event [N_CTX];

  // The reset copy of the pipeline holds a random level until the first clock
  // edge, so nothing is written before the reset has been seen.
  bit reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  initial begin
    string dir;
    for (int c = 0; c < N_CTX; c++) ctx_event[c] = -1;
    if ($value$plusargs("dump=%s", dir)) begin
      fd = $fopen($sformatf("%s/pu_sector%0d.csv", dir, SECTOR), "w");
      if (fd == 0) $fatal(1, "cannot open the accuracy dump in %s", dir);
    end
  end

  final if (fd != 0) $fclose(fd);

  // We sign-extend by hand, because Verilator prints wrong upper bits for %d
  // of $signed on a slice of a wide vector.
  function automatic int signed_field(int value, int width);
    return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
  endfunction

  // Region slot j of this pipeline is region 3 x SECTOR + j
  function automatic int region_of(logic [5:0] tok);
    return 3 * SECTOR + int'(tok[1:0]);
  endfunction

  // Events are loaded in start order, so the load count names the event.
  // The out_id order lets the reader check that numbering against the event ids.
  always @(posedge clk) begin
    if (fd != 0 && rst_n && reset_seen) begin
      if (load_start && load_slot == 2'd0) begin
        ctx_event[load_ctx] = loads;
        $fwrite(fd, "E,%0d,%0d\n", loads, load_ctx);
        loads++;
      end
      if (out_start) begin
        $fwrite(fd, "O,%0d,%0d\n", outs, out_id);
        outs++;
      end
    end
  end

  // Link decisions
  always @(posedge clk) begin
    if (fd != 0 && rst_n && reset_seen && link_start) begin
      int event_index;
      int region;
      int eta;
      int phi;
      logic [ROBJ_W-1:0] obj;
      event_index = ctx_event[link_tok[4:2]];
      region = region_of(link_tok);
      $fwrite(fd, "LR,%0d,%0d\n", event_index, region);
      for (int t = 0; t < N_TRK; t++) begin
        if (!link_trk_valid[t]) continue;
        obj = link_trk[ROBJ_W*t+:ROBJ_W];
        eta = signed_field(int'(obj[`BRM_OBJ_ETA]), `BRM_ETA_W);
        phi = signed_field(int'(obj[`BRM_OBJ_PHI]), `BRM_PHI_W);
        $fwrite(fd, "T,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d\n", event_index, region, t,
                obj[`BRM_OBJ_PT], eta, phi, obj[`BRM_ROBJ_CORE], link_trk_primary[t],
                link_trk_mu_linked[t], link_trk_clu_linked[t], link_trk_clu_index[4*t+:4]);
      end
      for (int c = 0; c < N_CLU; c++) begin
        if (!link_clu_valid[c]) continue;
        obj = link_clu[ROBJ_W*c+:ROBJ_W];
        eta = signed_field(int'(obj[`BRM_OBJ_ETA]), `BRM_ETA_W);
        phi = signed_field(int'(obj[`BRM_OBJ_PHI]), `BRM_PHI_W);
        $fwrite(fd, "C,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d\n", event_index, region, c,
                obj[`BRM_OBJ_PT], eta, phi, obj[`BRM_ROBJ_CORE], obj[`BRM_OBJ_EM]);
      end
    end
  end

  // Weighted candidates
  always @(posedge clk) begin
    if (fd != 0 && rst_n && reset_seen && weight_start) begin
      int event_index;
      int region;
      int eta;
      int phi;
      logic [WCAND_W-1:0] rec;
      event_index = ctx_event[weight_tok[4:2]];
      region = region_of(weight_tok);
      $fwrite(fd, "WR,%0d,%0d\n", event_index, region);
      for (int i = 0; i < `BRM_N_CAND; i++) begin
        rec = weight_cand[WCAND_W*i+:WCAND_W];
        if (!rec[`BRM_CAND_VALID]) continue;
        eta = signed_field(int'(rec[`BRM_CAND_ETA]), `BRM_ETA_W);
        phi = signed_field(int'(rec[`BRM_CAND_PHI]), `BRM_PHI_W);
        $fwrite(fd, "W,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d\n", event_index, region, i,
                rec[`BRM_CAND_TYPE], rec[`BRM_CAND_PT], eta, phi, rec[`BRM_CAND_CORE],
                rec[`BRM_CAND_PRIMARY], rec[`BRM_WCAND_WEIGHT], rec[`BRM_WCAND_WPT]);
      end
    end
  end

endmodule

bind brm_region_pipe brm_pu_monitor #(
    .SECTOR(SECTOR)
) u_pu_monitor (
    .clk                (clk),
    .rst_n              (rst_n),
    .load_start         (load_start),
    .load_slot          (load_slot),
    .load_ctx           (load_ctx),
    .out_start          (out_start),
    .out_id             (out_id),
    .link_start         (u_front.u_linker.out_start),
    .link_tok           (u_front.u_linker.out_tok),
    .link_trk           (u_front.u_linker.m_trk),
    .link_clu           (u_front.u_linker.m_clu),
    .link_trk_valid     (u_front.u_linker.m_trk_valid),
    .link_clu_valid     (u_front.u_linker.m_clu_valid),
    .link_trk_primary   (u_front.u_linker.m_trk_primary),
    .link_trk_mu_linked (u_front.u_linker.m_trk_mu_linked),
    .link_trk_clu_linked(u_front.u_linker.m_trk_clu_linked),
    .link_trk_clu_index (u_front.u_linker.m_trk_clu_index),
    .weight_start       (u_weight.out_start),
    .weight_tok         (u_weight.out_tok),
    .weight_cand        (u_weight.m_wcand)
);
`default_nettype wire
