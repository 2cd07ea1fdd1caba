`include "brm_defs.vh"

// Concentrator of one region and object type.
// Each cycle it takes up to N_SEL object heads of the current event, at most one
// per crosspoint, round-robin from a pointer that moves past the last crosspoint
// served. A close marker at a head pops without a selection slot and parks its
// crosspoint until every crosspoint has popped its marker. In that completion
// cycle the parked crosspoints already offer the next event's objects.
module brm_concentrator #(
    parameter integer N_XP  = `BRM_N_TRK_LINKS,
    parameter integer N_SEL = `BRM_CONC_TRK
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [                N_XP-1:0] s_head_valid,
    input  wire [N_XP*(`BRM_ROBJ_W+1)-1:0] s_head_data,
    output wire [                N_XP-1:0] m_pop,
    input  wire                            s_full,
    output wire [               N_SEL-1:0] m_valid,
    output wire [   N_SEL*`BRM_ROBJ_W-1:0] m_data,
    output wire                            m_complete
);

  localparam integer W = `BRM_ROBJ_W;
  localparam integer PTR_W = (N_XP > 1) ? $clog2(N_XP) : 1;
  localparam integer SLOT_W = $clog2(N_SEL + 1);
  localparam [SLOT_W-1:0] SEL_MAX = N_SEL[SLOT_W-1:0];
  localparam [PTR_W:0] XP_COUNT = N_XP[PTR_W:0];

  reg [N_XP-1:0] done_reg;
  reg [PTR_W-1:0] ptr_reg;
  reg [N_SEL-1:0] valid_reg;
  reg [N_SEL*W-1:0] data_reg;
  reg complete_reg;

  // Markers and completion
  reg [N_XP-1:0] head_marker;
  integer i;

  always @* begin
    for (i = 0; i < N_XP; i = i + 1) head_marker[i] = s_head_data[i*(W+1)+W];
  end

  wire [N_XP-1:0] marker_pop = s_head_valid & head_marker & ~done_reg;
  wire all_done = &(done_reg | marker_pop);
  wire complete = all_done && !s_full;
  wire [N_XP-1:0] eligible = s_head_valid & ~head_marker & (~done_reg | {N_XP{complete}});

  // Round-robin pick of up to N_SEL heads
  reg [N_XP-1:0] rotated;
  reg [N_XP-1:0] rotated_pick;
  reg [N_XP*SLOT_W-1:0] rotated_slot;
  reg [N_XP-1:0] pick;
  reg [N_XP*SLOT_W-1:0] slot_of;
  reg [SLOT_W-1:0] taken;
  reg [PTR_W:0] last_rotated;
  reg [PTR_W:0] ptr_sum;
  reg [PTR_W-1:0] ptr_next;
  integer j;
  integer idx;

  always @* begin
    for (j = 0; j < N_XP; j = j + 1) begin
      idx = $signed({{(32 - PTR_W) {1'b0}}, ptr_reg}) + j;
      if (idx >= N_XP) idx = idx - N_XP;
      rotated[j] = eligible[idx];
    end

    taken = {SLOT_W{1'b0}};
    last_rotated = {(PTR_W + 1) {1'b0}};
    for (j = 0; j < N_XP; j = j + 1) begin
      rotated_slot[j*SLOT_W+:SLOT_W] = taken;
      rotated_pick[j] = rotated[j] && (taken < SEL_MAX);
      if (rotated_pick[j]) begin
        taken = taken + 1'b1;
        last_rotated = j[PTR_W:0];
      end
    end

    for (i = 0; i < N_XP; i = i + 1) begin
      idx = i - $signed({{(32 - PTR_W) {1'b0}}, ptr_reg});
      if (idx < 0) idx = idx + N_XP;
      pick[i] = rotated_pick[idx];
      slot_of[i*SLOT_W+:SLOT_W] = rotated_slot[idx*SLOT_W+:SLOT_W];
    end

    ptr_sum = {1'b0, ptr_reg} + last_rotated + 1'b1;
    if (ptr_sum >= XP_COUNT) ptr_sum = ptr_sum - XP_COUNT;
    ptr_next = (taken != {SLOT_W{1'b0}}) ? ptr_sum[PTR_W-1:0] : ptr_reg;
  end

  // Bundle
  reg [N_SEL*W-1:0] bundle;
  reg [N_SEL-1:0] bundle_valid;
  reg [SLOT_W-1:0] slot;
  integer s;

  always @* begin
    bundle = {(N_SEL * W) {1'b0}};
    slot   = {SLOT_W{1'b0}};
    for (s = 0; s < N_SEL; s = s + 1) begin
      bundle_valid[s] = taken > slot;
      for (i = 0; i < N_XP; i = i + 1) begin
        if (pick[i] && (slot_of[i*SLOT_W+:SLOT_W] == slot))
          bundle[s*W+:W] = bundle[s*W+:W] | s_head_data[i*(W+1)+:W];
      end
      slot = slot + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg     <= {N_XP{1'b0}};
      ptr_reg      <= {PTR_W{1'b0}};
      valid_reg    <= {N_SEL{1'b0}};
      complete_reg <= 1'b0;
    end else begin
      done_reg     <= complete ? {N_XP{1'b0}} : (done_reg | marker_pop);
      ptr_reg      <= ptr_next;
      valid_reg    <= bundle_valid;
      complete_reg <= complete;
    end
  end

  always @(posedge clk) data_reg <= bundle;

  assign m_pop      = pick | marker_pop;
  assign m_valid    = valid_reg;
  assign m_data     = data_reg;
  assign m_complete = complete_reg;

endmodule
