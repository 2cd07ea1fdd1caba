`default_nettype none
`include "brm_defs.vh"

// Bound checks of the pile-up weight engine
module brm_pu_weight_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                in_start,
    input logic [                         5:0] in_tok,
    input logic [ `BRM_N_CAND*`BRM_CAND_W-1:0] s_cand,
    input logic [              `BRM_CFG_W-1:0] cfg_bank0,
    input logic [              `BRM_CFG_W-1:0] cfg_bank1,
    input logic                                out_start,
    input logic [                         5:0] out_tok,
    input logic [`BRM_N_CAND*`BRM_WCAND_W-1:0] m_wcand
);

  localparam int N_CAND = `BRM_N_CAND;
  localparam int N_TRK = `BRM_CAP_TRK;
  localparam int CAND_W = `BRM_CAND_W;
  localparam int WCAND_W = `BRM_WCAND_W;
  localparam int LATENCY = `BRM_L_WEIGHT;
  localparam int PERIOD = `BRM_SLOT_PERIOD;
  localparam int WT_W = `BRM_PU_WT_W;
  localparam int WPT_MAX = (1 << `BRM_WPT_W) - 1;
  localparam int WEIGHT_MAX = (1 << `BRM_WEIGHT_W) - 1;

  function automatic logic is_charged(logic [CAND_W-1:0] cand);
    return cand[`BRM_CAND_VALID] && cand[`BRM_CAND_TYPE] inside {`BRM_TYPE_CHARGED,
                                                               `BRM_TYPE_ELECTRON, `BRM_TYPE_MUON};
  endfunction

  function automatic logic is_neutral(logic [CAND_W-1:0] cand);
    return cand[`BRM_CAND_VALID] && cand[`BRM_CAND_TYPE] inside {`BRM_TYPE_NEUTRAL,
                                                               `BRM_TYPE_PHOTON};
  endfunction

  function automatic int weight_field(int w);
    return ((w + 32) >> 6) > WEIGHT_MAX ? WEIGHT_MAX : (w + 32) >> 6;
  endfunction

  function automatic int scaled_pt(int pt, int w);
    longint wpt = (longint'(pt) * w + 256) >> 9;
    return wpt > WPT_MAX ? WPT_MAX : int'(wpt);
  endfunction

  // Region without a primary charged neighbour for any neutral
  function automatic logic no_neighbour(logic [N_CAND*CAND_W-1:0] cands);
    for (int i = 0; i < N_TRK; i++) begin
      logic [CAND_W-1:0] cand = cands[CAND_W*i+:CAND_W];
      if (is_charged(cand) && cand[`BRM_CAND_PRIMARY] && cand[`BRM_CAND_PT] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic passed_through(logic [N_CAND*CAND_W-1:0] cands,
                                          logic [N_CAND*WCAND_W-1:0] wcand);
    for (int i = 0; i < N_CAND; i++)
    if (wcand[WCAND_W*i+:CAND_W] != cands[CAND_W*i+:CAND_W]) return 1'b0;
    return 1'b1;
  endfunction

  // A primary charged candidate gets weight 1.0 and 64 x pT. Pile-up charged
  // and null candidates get zero weight and zero weighted pT.
  function automatic logic charged_ok(logic [N_CAND*WCAND_W-1:0] wcand);
    for (int i = 0; i < N_CAND; i++) begin
      logic [WCAND_W-1:0] rec = wcand[WCAND_W*i+:WCAND_W];
      int pt = int'(rec[`BRM_CAND_PT]);
      logic primary = i < N_TRK && is_charged(rec[CAND_W-1:0]) && rec[`BRM_CAND_PRIMARY];
      logic neutral = i >= N_TRK && is_neutral(rec[CAND_W-1:0]);
      if (primary && (rec[`BRM_WCAND_WEIGHT] != `BRM_WEIGHT_ONE || int'(rec[`BRM_WCAND_WPT]) != 64 * pt))
        return 1'b0;
      if (!primary && !neutral && (rec[`BRM_WCAND_WEIGHT] != '0 || rec[`BRM_WCAND_WPT] != '0))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // The weight field of a neutral is (w + 32) >> 6, so its weighted pT w
  // lies within 32 of 64 times the field.
  function automatic logic neutral_consistent(logic [N_CAND*WCAND_W-1:0] wcand);
    for (int i = N_TRK; i < N_CAND; i++) begin
      logic [WCAND_W-1:0] rec = wcand[WCAND_W*i+:WCAND_W];
      int pt = int'(rec[`BRM_CAND_PT]);
      int field = int'(rec[`BRM_WCAND_WEIGHT]);
      int wpt = int'(rec[`BRM_WCAND_WPT]);
      int w_low = field == 0 ? 0 : 64 * field - 32;
      int w_high = field == WEIGHT_MAX ? (1 << WT_W) - 1 : 64 * field + 31;
      if (is_neutral(
              rec[CAND_W-1:0]
          ) && (wpt < scaled_pt(
              pt, w_low
          ) || wpt > scaled_pt(
              pt, w_high
          )))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Without a neighbour every valid neutral gets entry 0 of its band's table
  function automatic logic lone_neutrals_ok(logic [N_CAND*WCAND_W-1:0] wcand, int expected);
    for (int i = N_TRK; i < N_CAND; i++) begin
      logic [WCAND_W-1:0] rec = wcand[WCAND_W*i+:WCAND_W];
      if (is_neutral(rec[CAND_W-1:0]) && int'(rec[`BRM_WCAND_WEIGHT]) != expected) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Neutrals whose weight field lies in [low, high]
  function automatic logic neutral_weight_in(logic [N_CAND*WCAND_W-1:0] wcand, int low, int high);
    for (int i = N_TRK; i < N_CAND; i++) begin
      logic [WCAND_W-1:0] rec = wcand[WCAND_W*i+:WCAND_W];
      int field = int'(rec[`BRM_WCAND_WEIGHT]);
      if (is_neutral(rec[CAND_W-1:0]) && field >= low && field <= high) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic has_pileup_charged(logic [N_CAND*WCAND_W-1:0] wcand);
    for (int i = 0; i < N_TRK; i++) begin
      logic [WCAND_W-1:0] rec = wcand[WCAND_W*i+:WCAND_W];
      if (is_charged(rec[CAND_W-1:0]) && !rec[`BRM_CAND_PRIMARY]) return 1'b1;
    end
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

  // At most two regions in flight, because the latency is below two periods
  logic [N_CAND*CAND_W-1:0] flight_cand [2];
  logic                     flight_lone [2];
  int                       flight_w0   [2];
  logic                     flight_valid[2];
  logic                     write_ptr;
  logic                     read_ptr;
  logic [   `BRM_CFG_W-1:0] cfg_in;

  assign cfg_in = in_tok[5] ? cfg_bank1 : cfg_bank0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '{1'b0, 1'b0};
      write_ptr    <= 1'b0;
      read_ptr     <= 1'b0;
    end else begin
      if (out_start) begin
        flight_valid[read_ptr] <= 1'b0;
        read_ptr <= !read_ptr;
      end
      if (in_start) begin
        flight_cand[write_ptr] <= s_cand;
        flight_lone[write_ptr] <= no_neighbour(s_cand);
        flight_w0[write_ptr] <= weight_field(
            int'(cfg_in[`BRM_CFG_WT_LSB+WT_W*`BRM_PU_WT_N*in_tok[1:0]+:WT_W])
        );
        flight_valid[write_ptr] <= 1'b1;
        write_ptr <= !write_ptr;
      end
    end
  end

  wire checked = out_start && flight_valid[read_ptr];

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_start && started |-> since_start >= PERIOD)
  else $error("weight engine start %0d cycles after the previous one", since_start);

  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !in_start && since_start < PERIOD |-> $stable(
      in_tok
  ) && $stable(
      s_cand
  ))
  else $error("weight engine input changed inside its window");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset > LATENCY |-> out_start == $past(
      in_start, LATENCY
  ))
  else $error("weight engine output start not %0d cycles after its start", LATENCY);

  a_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_start && since_reset > LATENCY |-> out_tok == $past(
      in_tok, LATENCY
  ))
  else $error("weight engine token %h does not match its start", out_tok);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) !out_start && since_reset > 1 |-> $stable(
      out_tok
  ) && $stable(
      m_wcand
  ))
  else $error("weight engine output changed between starts");

  a_candidates :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> passed_through(
      flight_cand[read_ptr], m_wcand
  ))
  else $error("weight engine changed a candidate record");

  a_charged :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> charged_ok(m_wcand))
  else $error("charged or null candidate with a wrong weight or weighted pT");

  a_neutral_scaled :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> neutral_consistent(m_wcand))
  else $error("neutral weighted pT does not match its weight field");

  a_lone_neutral :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && flight_lone[read_ptr] |-> lone_neutrals_ok(
      m_wcand, flight_w0[read_ptr]
  ))
  else $error("neutral without neighbours not at weight table entry 0");

  // Cover points
  c_weight_lone_neutral :
  cover property (@(posedge clk) disable iff (!rst_n) checked && flight_lone[read_ptr] && neutral_weight_in(
      m_wcand, 0, WEIGHT_MAX
  ));

  c_weight_neighbours :
  cover property (@(posedge clk) disable iff (!rst_n) checked && !flight_lone[read_ptr] && neutral_weight_in(
      m_wcand, 0, WEIGHT_MAX
  ));

  c_weight_zero :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && neutral_weight_in(
      m_wcand, 0, 0
  ));

  c_weight_partial :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && neutral_weight_in(
      m_wcand, 1, int'(`BRM_WEIGHT_ONE) - 1
  ));

  c_weight_one :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && neutral_weight_in(
      m_wcand, int'(`BRM_WEIGHT_ONE), WEIGHT_MAX
  ));

  c_weight_pileup_charged :
  cover property (@(posedge clk) disable iff (!rst_n) out_start && has_pileup_charged(m_wcand));

  c_weight_odd_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) in_start && in_tok[5]);

endmodule

bind brm_pu_weight brm_pu_weight_chk u_pu_weight_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_start (in_start),
    .in_tok   (in_tok),
    .s_cand   (s_cand),
    .cfg_bank0(cfg_bank0),
    .cfg_bank1(cfg_bank1),
    .out_start(out_start),
    .out_tok  (out_tok),
    .m_wcand  (m_wcand)
);
`default_nettype wire
