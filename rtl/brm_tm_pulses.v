`include "brm_defs.vh"

// Turns up to N events per cycle into one pulse per event for a counter. Events
// that meet in one cycle wait in a small pending count and leave one per cycle.
module brm_tm_pulses #(
    parameter N = 6
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] s_events,
    output wire         m_pulse
);

  localparam PENDING_W = 4;
  localparam [PENDING_W-1:0] PENDING_MAX = {PENDING_W{1'b1}};

  reg [PENDING_W-1:0] pending_reg;
  reg                 pulse_reg;

  reg [PENDING_W-1:0] arrivals;
  reg [  PENDING_W:0] total;

  always @(*) begin : p_count
    integer i;
    arrivals = {PENDING_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      arrivals = arrivals + {{(PENDING_W - 1) {1'b0}}, s_events[i]};
    end
    total = {1'b0, pending_reg} + {1'b0, arrivals};
  end

  // The pending count saturates. Only a burst far above the event rate can
  // fill it.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {PENDING_W{1'b0}};
      pulse_reg   <= 1'b0;
    end else begin
      pulse_reg <= (total != {(PENDING_W + 1) {1'b0}});
      if (total == {(PENDING_W + 1) {1'b0}}) begin
        pending_reg <= {PENDING_W{1'b0}};
      end else if (total > {1'b0, PENDING_MAX}) begin
        pending_reg <= PENDING_MAX;
      end else begin
        pending_reg <= total[PENDING_W-1:0] - 1'b1;
      end
    end
  end

  assign m_pulse = pulse_reg;

endmodule
