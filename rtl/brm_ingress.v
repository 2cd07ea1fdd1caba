`include "brm_defs.vh"

// Ingress queue, dispatcher and crosspoint credits of one link.
// The queue holds filtered objects and close markers of up to two events. Each
// cycle the head goes to every region left in its mask for which we hold a
// credit, and it is popped once no region is left. A marker goes to every region.
module brm_ingress #(
    parameter integer LINK      = 0,
    parameter integer DEPTH     = `BRM_INGRESS_DEPTH,
    parameter integer N_REGIONS = `BRM_N_REGIONS,
    parameter integer REGION_W  = 5,
    parameter integer XP_DEPTH  = `BRM_XP_DEPTH
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_obj_valid,
    input  wire [`BRM_PAYLOAD_W-1:0] s_obj_data,
    input  wire [    `BRM_POS_W-1:0] s_obj_pos,
    input  wire [     N_REGIONS-1:0] s_obj_mask,
    input  wire [      REGION_W-1:0] s_obj_core,
    input  wire                      s_eoe,
    output wire [     N_REGIONS-1:0] m_xp_push,
    output wire [     `BRM_ROBJ_W:0] m_xp_data,
    output wire [     N_REGIONS-1:0] m_xp_core,
    input  wire [     N_REGIONS-1:0] s_xp_pop
);

  localparam integer ENTRY_W = 1 + REGION_W + N_REGIONS + `BRM_POS_W + `BRM_PAYLOAD_W;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer CREDIT_W = $clog2(XP_DEPTH + 1);
  localparam integer MASK_LSB = `BRM_POS_W + `BRM_PAYLOAD_W;
  localparam integer CORE_LSB = MASK_LSB + N_REGIONS;
  localparam integer MARKER_BIT = CORE_LSB + REGION_W;
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_INIT = XP_DEPTH[CREDIT_W-1:0];
  localparam [`BRM_LINK_W-1:0] LINK_ID = LINK[`BRM_LINK_W-1:0];

  // Queue storage
  reg  [ENTRY_W-1:0] queue_mem                                    [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               in_valid = s_obj_valid || s_eoe;
  wire               push = in_valid && (count_reg != FULL_COUNT);
  wire [ENTRY_W-1:0] in_entry;

  assign in_entry = s_eoe ? {1'b1, {(ENTRY_W - 1) {1'b0}}} :
      {1'b0, s_obj_core, s_obj_mask, s_obj_pos, s_obj_data};

  always @(posedge clk) begin
    if (push) queue_mem[wr_ptr_reg] <= in_entry;
  end

  // Head
  wire [ENTRY_W-1:0] head = queue_mem[rd_ptr_reg];
  wire head_valid = count_reg != {COUNT_W{1'b0}};
  wire head_marker = head[MARKER_BIT];
  wire [N_REGIONS-1:0] head_mask = head_marker ? {N_REGIONS{1'b1}} : head[CORE_LSB-1:MASK_LSB];
  wire [REGION_W-1:0] head_core = head[MARKER_BIT-1:CORE_LSB];

  // Dispatch against credits
  reg [N_REGIONS-1:0] sent_reg;
  reg [N_REGIONS*CREDIT_W-1:0] credit_reg;
  reg [N_REGIONS*CREDIT_W-1:0] credit_next;
  reg [N_REGIONS-1:0] return_reg;
  reg [N_REGIONS-1:0] credit_ok;
  reg [N_REGIONS-1:0] core_hit;

  wire [N_REGIONS-1:0] remaining = head_mask & ~sent_reg;
  wire [N_REGIONS-1:0] send = {N_REGIONS{head_valid}} & remaining & credit_ok;
  wire head_done = head_valid && ((remaining & ~send) == {N_REGIONS{1'b0}});

  integer r;

  always @* begin
    for (r = 0; r < N_REGIONS; r = r + 1) begin
      credit_ok[r] = credit_reg[r*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}};
      credit_next[r*CREDIT_W+:CREDIT_W] = credit_reg[r*CREDIT_W+:CREDIT_W]
          - {{(CREDIT_W - 1) {1'b0}}, send[r]} + {{(CREDIT_W - 1) {1'b0}}, return_reg[r]};
      core_hit[r] = !head_marker && (head_core == r[REGION_W-1:0]);
    end
  end

  // Pointers and credits
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
      sent_reg   <= {N_REGIONS{1'b0}};
      return_reg <= {N_REGIONS{1'b0}};
      credit_reg <= {N_REGIONS{CREDIT_INIT}};
    end else begin
      if (push) wr_ptr_reg <= (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      if (head_done) rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, head_done};
      sent_reg <= head_done ? {N_REGIONS{1'b0}} : (sent_reg | send);
      return_reg <= s_xp_pop;
      credit_reg <= credit_next;
    end
  end

  assign m_xp_push = send;
  assign m_xp_data = {head_marker, 1'b0, LINK_ID, head[MASK_LSB-1:0]};
  assign m_xp_core = core_hit;

endmodule
