`default_nettype none
// Regionizer slice proof harness, from the filters to the stores of two regions
`include "brm_defs.vh"

module brm_region_slice_formal #(
    parameter int ProveOrder = 0,
    parameter int WatchLink = 0,
    parameter int WatchRegion = 0,
    parameter int NumLinks = 2,
    parameter int NumSelect = 1,
    parameter int Cap = 2,
    parameter int CountW = 2,
    parameter int IngressDepth = 2,
    parameter int XpDepth = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [               NumLinks-1:0] obj_valid,
    input logic [NumLinks*`BRM_PAYLOAD_W-1:0] obj_data,
    input logic [    NumLinks*`BRM_POS_W-1:0] obj_pos,
    input logic [               NumLinks-1:0] eoe,
    input logic                               close,
    input logic [                        1:0] bank_pop,
    input logic                               pick,
    input logic                               pick_later
);

  // Regions 0 and 1 share sector 0, so an object between bands 0 and 1 goes to
  // both, and the sector's halo reaches across the phi wrap.
  localparam int NumRegions = 2;
  localparam int Width = `BRM_ROBJ_W;
  localparam int XpWidth = Width + 1;

  // The charge bit marks the watched object and the top z0 bit a later object
  // of the same link, because nothing in the slice reads either.
  localparam int Tag = `BRM_OBJ_CHARGE;
  localparam int LaterTag = `BRM_PAYLOAD_W - 2;

  logic [        NumLinks*NumRegions-1:0] push;
  logic [        NumLinks*NumRegions-1:0] core;
  logic [        NumLinks*NumRegions-1:0] pop;
  logic [           NumLinks*XpWidth-1:0] link_data;
  logic [NumLinks*NumRegions*XpWidth-1:0] head_data;
  logic [                   NumLinks-1:0] ingress_full;
  logic [                   NumLinks-1:0] mask_hit;
  logic [                   NumLinks-1:0] watch_now;
  logic [                   NumLinks-1:0] watch_later;

  logic                                   started = 1'b0;
  logic                                   picked_reg;

  // Registered history of the watched objects
  logic                                   held_reg;
  logic                                   popped_reg;
  logic                                   popped_now_reg;
  logic                                   later_picked_reg;
  logic [                            1:0] seen_reg;
  logic                                   unlisted_reg;

  always_comb
    for (int l = 0; l < NumLinks; l++) begin
      watch_now[l] = pick && !picked_reg && obj_valid[l] && (l == WatchLink);
      watch_later[l] = pick_later && picked_reg && held_reg && !later_picked_reg &&
          obj_valid[l] && mask_hit[l] && (l == WatchLink);
    end

  // Filters and ingress queues
  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    logic [`BRM_PAYLOAD_W-1:0] payload;
    logic [`BRM_N_REGIONS-1:0] mask;
    logic [               4:0] core_region;

    always_comb begin
      payload = obj_data[l*`BRM_PAYLOAD_W+:`BRM_PAYLOAD_W];
      payload[Tag] = watch_now[l];
      payload[LaterTag] = watch_later[l];
    end

    brm_region_filter u_filter (
        .s_eta ($signed(payload[`BRM_OBJ_ETA])),
        .s_phi ($signed(payload[`BRM_OBJ_PHI])),
        .m_mask(mask),
        .m_core(core_region)
    );

    assign mask_hit[l] = mask[WatchRegion];

    brm_ingress #(
        .LINK     (l),
        .DEPTH    (IngressDepth),
        .N_REGIONS(NumRegions),
        .REGION_W (5),
        .XP_DEPTH (XpDepth)
    ) u_ingress (
        .clk        (clk),
        .rst_n      (rst_n),
        .s_obj_valid(obj_valid[l]),
        .s_obj_data (payload),
        .s_obj_pos  (obj_pos[l*`BRM_POS_W+:`BRM_POS_W]),
        .s_obj_mask (mask[NumRegions-1:0]),
        .s_obj_core (core_region),
        .s_eoe      (eoe[l]),
        .m_xp_push  (push[l*NumRegions+:NumRegions]),
        .m_xp_data  (link_data[l*XpWidth+:XpWidth]),
        .m_xp_core  (core[l*NumRegions+:NumRegions]),
        .s_xp_pop   (pop[l*NumRegions+:NumRegions])
    );

    assign ingress_full[l] = u_ingress.count_reg == IngressDepth;
  end

  // Crosspoints, concentrator and store of each region
  logic [            NumRegions-1:0] complete;
  logic [  NumRegions*NumSelect-1:0] bundle_tag;
  logic [  NumRegions*NumSelect-1:0] bundle_listed;
  logic [`BRM_LATE_W*NumRegions-1:0] region_late_drops;

  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    logic [NumLinks-1:0] xp_head_valid;
    logic [NumLinks*XpWidth-1:0] xp_head_data;
    logic [NumLinks-1:0] xp_pop;
    logic [NumSelect-1:0] valid;
    logic [NumSelect*Width-1:0] data;
    logic full;

    for (genvar l = 0; l < NumLinks; l++) begin : g_xp
      logic [XpWidth-1:0] tap;

      assign tap = {
        link_data[l*XpWidth+Width], core[l*NumRegions+r], link_data[l*XpWidth+:Width-1]
      };

      brm_crosspoint #(
          .WIDTH(XpWidth),
          .DEPTH(XpDepth)
      ) u_xp (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(push[l*NumRegions+r]),
          .s_data (tap),
          .m_valid(xp_head_valid[l]),
          .m_data (xp_head_data[l*XpWidth+:XpWidth]),
          .m_pop  (xp_pop[l])
      );

      assign pop[l*NumRegions+r] = xp_pop[l];
      assign head_data[(l*NumRegions+r)*XpWidth+:XpWidth] = xp_head_data[l*XpWidth+:XpWidth];
    end

    brm_concentrator #(
        .N_XP (NumLinks),
        .N_SEL(NumSelect)
    ) u_conc (
        .clk         (clk),
        .rst_n       (rst_n),
        .s_head_valid(xp_head_valid),
        .s_head_data (xp_head_data),
        .m_pop       (xp_pop),
        .s_full      (full),
        .m_valid     (valid),
        .m_data      (data),
        .m_complete  (complete[r])
    );

    brm_trunc_store #(
        .CAP  (Cap),
        .CNT_W(CountW),
        .N_IN (NumSelect)
    ) u_store (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_valid       (valid),
        .s_data        (data),
        .s_complete    (complete[r]),
        .m_full        (full),
        .s_close       (close),
        .s_bank_pop    (bank_pop[r]),
        .m_bank        (),
        .m_bank_cnt    (),
        .m_drops       (),
        .m_overrun_next(),
        .m_late_drops  (region_late_drops[r*`BRM_LATE_W+:`BRM_LATE_W])
    );

    for (genvar s = 0; s < NumSelect; s++) begin : g_slot
      assign bundle_tag[r*NumSelect+s] = valid[s] && data[s*Width+Tag];
      assign bundle_listed[r*NumSelect+s] = u_store.new_ok[s];
    end
  end

  // Watched crosspoint and region
  localparam int Watched = WatchLink * NumRegions + WatchRegion;

  wire                    xp_pop = pop[Watched];
  wire                    head_first = head_data[Watched*XpWidth+Tag];
  wire                    head_later = head_data[Watched*XpWidth+LaterTag];
  wire  [`BRM_LATE_W-1:0] late_drops = region_late_drops[WatchRegion*`BRM_LATE_W+:`BRM_LATE_W];
  logic [            1:0] tags_seen;
  logic                   tag_listed;

  always_comb begin
    tags_seen  = '0;
    tag_listed = 1'b0;
    for (int s = 0; s < NumSelect; s++) begin
      tags_seen += 2'(bundle_tag[WatchRegion*NumSelect+s]);
      tag_listed |= bundle_tag[WatchRegion*NumSelect+s] && bundle_listed[WatchRegion*NumSelect+s];
    end
  end

  wire       first_arrives = |watch_now;
  wire       pending = picked_reg && held_reg && !popped_reg;
  wire [2:0] seen_sum = 3'(seen_reg) + 3'(tags_seen);

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      picked_reg       <= 1'b0;
      held_reg         <= 1'b0;
      popped_reg       <= 1'b0;
      popped_now_reg   <= 1'b0;
      later_picked_reg <= 1'b0;
      seen_reg         <= '0;
      unlisted_reg     <= 1'b0;
    end else begin
      if (first_arrives) begin
        picked_reg <= 1'b1;
        held_reg   <= |(watch_now & mask_hit);
      end

      if (pending && xp_pop && head_first) popped_reg <= 1'b1;
      popped_now_reg <= pending && xp_pop && head_first;
      if (|watch_later) later_picked_reg <= 1'b1;

      seen_reg     <= (seen_sum > 3'd3) ? 2'd3 : seen_sum[1:0];
      unlisted_reg <= (tags_seen != 0) && !tag_listed;
    end
  end

  // Reset first, then receiver items within the queue
  always_comb begin
    if (!started) assume (!rst_n);
    for (int l = 0; l < NumLinks; l++) begin
      assume (!(obj_valid[l] && eoe[l]));
      assume (!((obj_valid[l] || eoe[l]) && ingress_full[l]));
    end
  end

  // Properties
  always_comb begin
    if (started && rst_n && ProveOrder == 0) begin
      // Nothing duplicated or sent to a region outside the mask
      assert (seen_reg <= 2'(held_reg));

      // A popped object is in the next bundle of its region
      if (popped_now_reg) assert (tags_seen == 2'd1);

      // Listed by the store or counted as a late drop
      if (unlisted_reg) assert (late_drops != 0);
    end

    // A later object of the link never leaves the crosspoint first
    if (started && rst_n && ProveOrder == 1) if (xp_pop && head_later) assert (popped_reg);
  end

endmodule
`default_nettype wire
