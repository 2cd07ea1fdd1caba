`include "brm_defs.vh"

// Bound checker for brm_tm_collector
module brm_tm_collector_chk (
    input wire                                               clk,
    input wire                                               rst_n,
    input wire [             `BRM_N_INST*`BRM_N_STREAMS-1:0] m_axis_cand_tvalid,
    input wire [             `BRM_N_INST*`BRM_N_STREAMS-1:0] m_axis_cand_tlast,
    input wire [`BRM_N_INST*`BRM_N_STREAMS*`BRM_TUSER_W-1:0] m_axis_cand_tuser,
    input wire [                          `BRM_N_INST*4-1:0] fifo_count,
    input wire [                            `BRM_N_INST-1:0] due,
    input wire [                            `BRM_N_INST-1:0] busy,
    input wire [                                        3:0] subst_pending,
    input wire [                                        3:0] order_pending
);

  localparam int N_LANES = `BRM_N_INST;
  localparam int N_STREAMS = `BRM_N_STREAMS;
  localparam int USER_W = `BRM_TUSER_W;
  localparam int DEPTH = 8;

  default clocking cb @(posedge clk);
  endclocking

  a_reset_quiet :
  assert property (!rst_n |=> m_axis_cand_tvalid == '0);
  a_subst_pending :
  assert property (disable iff (!rst_n) subst_pending != 4'hF);
  a_order_pending :
  assert property (disable iff (!rst_n) order_pending != 4'hF);

  // Cover points
  c_collector_order_error :
  cover property (disable iff (!rst_n) order_pending != '0);

  genvar s;
  genvar p;
  generate
    for (s = 0; s < N_LANES; s = s + 1) begin : g_lane
      wire [N_STREAMS-1:0] valid = m_axis_cand_tvalid[s*N_STREAMS+:N_STREAMS];
      wire [N_STREAMS-1:0] last = m_axis_cand_tlast[s*N_STREAMS+:N_STREAMS];
      wire [USER_W-1:0] user0 = m_axis_cand_tuser[s*N_STREAMS*USER_W+:USER_W];
      int beat;
      bit open;
      always @(posedge clk) begin
        if (!rst_n) begin
          beat <= 0;
          open <= 1'b0;
        end else begin
          if (valid[0]) beat <= last[0] ? 0 : beat + 1;
          open <= valid[0] & ~last[0];
        end
      end

      // Streams of a lane are beat-aligned
      a_aligned :
      assert property (disable iff (!rst_n) valid == '0 || valid == '1);
      a_last_aligned :
      assert property (disable iff (!rst_n) last == '0 || last == '1);
      a_last_valid :
      assert property (disable iff (!rst_n) (last & ~valid) == '0);

      // Every event is 48 consecutive beats with TLAST on the last
      a_last_beat :
      assert property (disable iff (!rst_n) valid[0] |-> (last[0] == (beat == `BRM_OUT_BEATS - 1)));
      a_no_gap :
      assert property (disable iff (!rst_n) open |-> valid[0]);

      // Schedule queue and event overlap
      a_fifo_depth :
      assert property (disable iff (!rst_n) fifo_count[s*4+:4] <= DEPTH);
      a_fifo_push :
      assert property (disable iff (!rst_n)
          fifo_count[s*4+:4] == DEPTH |=> fifo_count[s*4+:4] <= DEPTH);
      a_due_idle :
      assert property (disable iff (!rst_n) due[s] |-> !busy[s]);

      c_collector_substituted :
      cover property (disable iff (!rst_n) valid[0] && beat == 0 && user0[32+`BRM_FLAG_SUBST]);

      c_collector_cut_in_output :
      cover property (disable iff (!rst_n)
          valid[0] && !user0[32+`BRM_FLAG_SUBST] ##1 valid[0] && user0[32+`BRM_FLAG_SUBST]);

      c_collector_queue_deep :
      cover property (disable iff (!rst_n) fifo_count[s*4+:4] >= 4'd5);

      // The reset is the case, so no disable
      c_collector_reset_in_output :
      cover property (!rst_n && open);

      // A substituted beat is a flagged null with the same id on all streams
      for (p = 0; p < N_STREAMS; p = p + 1) begin : g_stream
        wire [USER_W-1:0] user = m_axis_cand_tuser[(s*N_STREAMS+p)*USER_W+:USER_W];
        a_subst_error :
        assert property (disable iff (!rst_n) valid[p] && user[32+`BRM_FLAG_SUBST] |-> user[32+`BRM_FLAG_ERROR]);
        a_same_id :
        assert property (disable iff (!rst_n) valid[p] |-> user[`BRM_TUSER_ID] == user0[`BRM_TUSER_ID]);
      end
    end
  endgenerate

endmodule

bind brm_tm_collector brm_tm_collector_chk u_tm_collector_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_cand_tvalid(m_axis_cand_tvalid),
    .m_axis_cand_tlast(m_axis_cand_tlast),
    .m_axis_cand_tuser(m_axis_cand_tuser),
    .fifo_count({
      g_lane[5].count_reg,
      g_lane[4].count_reg,
      g_lane[3].count_reg,
      g_lane[2].count_reg,
      g_lane[1].count_reg,
      g_lane[0].count_reg
    }),
    .due({
      g_lane[5].due_reg,
      g_lane[4].due_reg,
      g_lane[3].due_reg,
      g_lane[2].due_reg,
      g_lane[1].due_reg,
      g_lane[0].due_reg
    }),
    .busy({
      g_lane[5].busy_reg,
      g_lane[4].busy_reg,
      g_lane[3].busy_reg,
      g_lane[2].busy_reg,
      g_lane[1].busy_reg,
      g_lane[0].busy_reg
    }),
    .subst_pending(u_subst_pulses.pending_reg),
    .order_pending(u_order_pulses.pending_reg)
);
