`include "brm_defs.vh"

// Verible cannot parse a pragma inside the port list, so the slang unused-port
// check is off for this whole module, for s_cand_tlast.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on

// Chip-level time-multiplex collector, built from a shared time base, six
// output lanes and the counted pulses of their events
module brm_tm_collector (
    input  wire                                               clk,
    input  wire                                               rst_n,
    input  wire [                           `BRM_N_SLOTS-1:0] s_sched_valid,
    input  wire [                 `BRM_N_SLOTS*`BRM_ID_W-1:0] s_sched_id,
    input  wire [             `BRM_N_SLOTS*`BRM_OFFSET_W-1:0] s_sched_offset,
    input  wire [ `BRM_N_INST*`BRM_N_STREAMS*`BRM_DATA_W-1:0] s_cand_tdata,
    input  wire [             `BRM_N_INST*`BRM_N_STREAMS-1:0] s_cand_tvalid,
    // TLAST is made from our own beat count
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `BRM_N_INST*`BRM_N_STREAMS-1:0] s_cand_tlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BRM_N_INST*`BRM_N_STREAMS*`BRM_TUSER_W-1:0] s_cand_tuser,
    output wire [ `BRM_N_INST*`BRM_N_STREAMS*`BRM_DATA_W-1:0] m_axis_cand_tdata,
    output wire [             `BRM_N_INST*`BRM_N_STREAMS-1:0] m_axis_cand_tvalid,
    output wire [             `BRM_N_INST*`BRM_N_STREAMS-1:0] m_axis_cand_tlast,
    output wire [`BRM_N_INST*`BRM_N_STREAMS*`BRM_TUSER_W-1:0] m_axis_cand_tuser,
    output wire                                               ev_subst,
    output wire                                               ev_order_error
);

  localparam N_LANES = `BRM_N_INST;
  localparam N_STREAMS = `BRM_N_STREAMS;
  localparam ID_W = `BRM_ID_W;
  localparam OFFSET_W = `BRM_OFFSET_W;
  localparam LANE_DATA_W = N_STREAMS * `BRM_DATA_W;
  localparam LANE_USER_W = N_STREAMS * `BRM_TUSER_W;
  localparam TIME_W = 9;

  // Free-running time base for due cycles
  reg [TIME_W-1:0] now_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {TIME_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  // Output lanes
  wire [N_LANES-1:0] lane_subst;
  wire [N_LANES-1:0] lane_order_error;

  genvar s;
  generate
    for (s = 0; s < N_LANES; s = s + 1) begin : g_lane
      brm_tm_collect_lane #(
          .TIME_W(TIME_W)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_now         (now_reg),
          .s_sched_valid (s_sched_valid[s]),
          .s_sched_id    (s_sched_id[s*ID_W+:ID_W]),
          .s_sched_offset(s_sched_offset[s*OFFSET_W+:OFFSET_W]),
          .s_cand_tdata  (s_cand_tdata[s*LANE_DATA_W+:LANE_DATA_W]),
          .s_cand_tvalid (s_cand_tvalid[s*N_STREAMS+:N_STREAMS]),
          .s_cand_tuser  (s_cand_tuser[s*LANE_USER_W+:LANE_USER_W]),
          .m_cand_tdata  (m_axis_cand_tdata[s*LANE_DATA_W+:LANE_DATA_W]),
          .m_cand_tvalid (m_axis_cand_tvalid[s*N_STREAMS+:N_STREAMS]),
          .m_cand_tlast  (m_axis_cand_tlast[s*N_STREAMS+:N_STREAMS]),
          .m_cand_tuser  (m_axis_cand_tuser[s*LANE_USER_W+:LANE_USER_W]),
          .m_subst       (lane_subst[s]),
          .m_order_error (lane_order_error[s])
      );
    end
  endgenerate

  // Event pulses
  brm_tm_pulses #(
      .N(N_LANES)
  ) u_subst_pulses (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(lane_subst),
      .m_pulse (ev_subst)
  );

  brm_tm_pulses #(
      .N(N_LANES)
  ) u_order_pulses (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(lane_order_error),
      .m_pulse (ev_order_error)
  );

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
