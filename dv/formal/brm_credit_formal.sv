`default_nettype none
// Crosspoint credit proof harness at two links by two regions
`include "brm_defs.vh"

module brm_credit_formal #(
    parameter int NumLinks = 2,
    parameter int NumRegions = 2,
    parameter int XpDepth = `BRM_XP_DEPTH,
    parameter int IngressDepth = `BRM_INGRESS_DEPTH
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [               NumLinks-1:0] obj_valid,
    input logic [NumLinks*`BRM_PAYLOAD_W-1:0] obj_data,
    input logic [    NumLinks*`BRM_POS_W-1:0] obj_pos,
    input logic [    NumLinks*NumRegions-1:0] obj_mask,
    input logic [               NumLinks-1:0] obj_core,
    input logic [               NumLinks-1:0] eoe,
    input logic [    NumLinks*NumRegions-1:0] pop
);

  localparam int CountW = $clog2(XpDepth + 1) + 1;

  logic [NumLinks*NumRegions-1:0] push;
  logic [NumLinks*NumRegions-1:0] head_valid;

  // Links and their crosspoints
  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    logic [ `BRM_ROBJ_W:0] xp_data;
    logic [NumRegions-1:0] xp_core;

    brm_ingress #(
        .LINK     (l),
        .DEPTH    (IngressDepth),
        .N_REGIONS(NumRegions),
        .REGION_W (1),
        .XP_DEPTH (XpDepth)
    ) u_ingress (
        .clk        (clk),
        .rst_n      (rst_n),
        .s_obj_valid(obj_valid[l]),
        .s_obj_data (obj_data[l*`BRM_PAYLOAD_W+:`BRM_PAYLOAD_W]),
        .s_obj_pos  (obj_pos[l*`BRM_POS_W+:`BRM_POS_W]),
        .s_obj_mask (obj_mask[l*NumRegions+:NumRegions]),
        .s_obj_core (obj_core[l]),
        .s_eoe      (eoe[l]),
        .m_xp_push  (push[l*NumRegions+:NumRegions]),
        .m_xp_data  (xp_data),
        .m_xp_core  (xp_core),
        .s_xp_pop   (pop[l*NumRegions+:NumRegions])
    );

    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      logic [`BRM_ROBJ_W:0] head_data;

      brm_crosspoint #(
          .WIDTH(`BRM_ROBJ_W + 1),
          .DEPTH(XpDepth)
      ) u_crosspoint (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(push[l*NumRegions+r]),
          .s_data (xp_data),
          .m_valid(head_valid[l*NumRegions+r]),
          .m_data (head_data),
          .m_pop  (pop[l*NumRegions+r])
      );
    end
  end

  // Occupancy as the dispatcher sees it, pushes minus credit returns
  logic [CountW-1:0] held[NumLinks*NumRegions];
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    for (int x = 0; x < NumLinks * NumRegions; x++)
    if (!rst_n) held[x] <= '0;
    else held[x] <= held[x] + CountW'(push[x]) - CountW'(pop[x]);
  end

  // Receiver items and concentrator pops
  always_comb begin
    if (!started) assume (!rst_n);
    for (int l = 0; l < NumLinks; l++) begin
      assume (!(obj_valid[l] && eoe[l]));
      if (obj_valid[l]) assume (obj_mask[l*NumRegions+obj_core[l]]);
    end
    for (int x = 0; x < NumLinks * NumRegions; x++) if (pop[x]) assume (head_valid[x]);
  end

  // Credits stay in 0..depth and no crosspoint overflows
  always_comb begin
    if (started && rst_n)
      for (int x = 0; x < NumLinks * NumRegions; x++) begin
        assert (held[x] <= XpDepth);
        assert (!(push[x] && held[x] == XpDepth));
        assert (head_valid[x] == (held[x] != 0));
      end
  end

endmodule
`default_nettype wire
