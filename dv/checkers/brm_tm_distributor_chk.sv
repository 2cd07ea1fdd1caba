`default_nettype none
`include "brm_defs.vh"

// Bound checker for brm_tm_distributor
module brm_tm_distributor_chk (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [ `BRM_N_LANES*`BRM_N_LINKS-1:0] s_axis_link_tready,
    input wire [  `BRM_N_INST*`BRM_N_LINKS-1:0] m_link_tvalid,
    input wire [              `BRM_N_SLOTS-1:0] m_evt_valid,
    input wire [    `BRM_N_SLOTS*`BRM_ID_W-1:0] m_evt_id,
    input wire [`BRM_N_SLOTS*`BRM_OFFSET_W-1:0] m_evt_offset,
    input wire [`BRM_N_SLOTS*`BRM_OFFSET_W-1:0] m_evt_advance,
    input wire [              `BRM_N_SLOTS-1:0] m_sched_valid,
    input wire [    `BRM_N_SLOTS*`BRM_ID_W-1:0] m_sched_id,
    input wire [`BRM_N_SLOTS*`BRM_OFFSET_W-1:0] m_sched_offset,
    input wire [                           6:0] ev_discard_cnt,
    input wire [ `BRM_N_SLOTS*`BRM_N_LANES-1:0] grant,
    input wire [ `BRM_N_SLOTS*`BRM_N_LANES-1:0] owner,
    input wire [                           3:0] tm_pending,
    input wire [              `BRM_N_SLOTS-1:0] locked,
    input wire                                  ev_tm_error
);

  localparam int N_LANES = `BRM_N_LANES;
  localparam int N_SLOTS = `BRM_N_SLOTS;
  localparam longint PERIOD = `BRM_EVENT_PERIOD;
  localparam longint EARLIEST = `BRM_EVENT_PERIOD - `BRM_HDR_WINDOW + 1;

  default clocking cb @(posedge clk);
  endclocking

  // Ready and reset
  a_ready :
  assert property (s_axis_link_tready == {N_LANES * `BRM_N_LINKS{rst_n}});

  a_reset_quiet :
  assert property (!rst_n |=> m_evt_valid == '0 && m_link_tvalid == '0);

  a_discard_range :
  assert property (disable iff (!rst_n) ev_discard_cnt <= N_LANES * `BRM_N_LINKS);

  // Error pulses never pile up to the saturation of their pending count
  a_tm_pending :
  assert property (disable iff (!rst_n) tm_pending != 4'hF);

  // Schedule copy
  a_sched :
  assert property (disable iff (!rst_n) m_sched_valid == m_evt_valid &&
                             (m_evt_valid == '0 ||
                              (m_sched_id == m_evt_id && m_sched_offset == m_evt_offset)));

  longint cycle;
  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Cover points
  // The pending count only moves when two lanes err in one cycle, so we cover
  // the counted pulse itself
  c_tm_error :
  cover property (disable iff (!rst_n) ev_tm_error);

  c_tm_discard :
  cover property (disable iff (!rst_n) ev_discard_cnt != '0);

  genvar s;
  genvar l;
  generate
    for (s = 0; s < N_SLOTS; s = s + 1) begin : g_slot
      wire [`BRM_OFFSET_W-1:0] offset = m_evt_offset[s*`BRM_OFFSET_W+:`BRM_OFFSET_W];
      wire [`BRM_OFFSET_W-1:0] advance = m_evt_advance[s*`BRM_OFFSET_W+:`BRM_OFFSET_W];

      // Grid point (start minus offset) of the last start
      longint last_point;
      bit started;
      longint point;
      longint distance;
      always_comb begin
        point = cycle - longint'(offset);
        distance = point - last_point;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          started <= 1'b0;
        end else if (m_evt_valid[s]) begin
          started <= 1'b1;
          last_point <= point;
        end
      end

      // Grid points of consecutive starts are at least a period apart. An
      // early lock starts 53 to 59 cycles after a grid point of the running
      // grid, and its advance brings that to a whole number of periods.
      a_spacing :
      assert property (disable iff (!rst_n)
          m_evt_valid[s] && started |-> (advance == '0) ? distance >= PERIOD :
              distance >= EARLIEST && (distance + longint'(advance)) % PERIOD == 0);

      a_advance_offset :
      assert property (disable iff (!rst_n) m_evt_valid[s] && advance != '0 |-> offset == '0);

      a_offset :
      assert property (disable iff (!rst_n)
          m_evt_valid[s] |-> m_evt_offset[s*`BRM_OFFSET_W+:`BRM_OFFSET_W] < `BRM_HDR_WINDOW);

      // A slot holds at most one lane
      a_one_lane :
      assert property (disable iff (!rst_n) $onehot0(
          owner[s*N_LANES+:N_LANES] | grant[s*N_LANES+:N_LANES]
      ));

      a_no_regrant :
      assert property (disable iff (!rst_n)
          grant[s*N_LANES+:N_LANES] != '0 |-> owner[s*N_LANES+:N_LANES] == '0);

      c_tm_start_late_header :
      cover property (disable iff (!rst_n) m_evt_valid[s] && offset != '0);

      c_tm_early_lock :
      cover property (disable iff (!rst_n) m_evt_valid[s] && advance != '0);

      // Lane moves of the slot and early-lock starts each stay marked for a
      // few cycles, because the lane is taken before the start leaves
      wire [N_LANES-1:0] holder = owner[s*N_LANES+:N_LANES] | grant[s*N_LANES+:N_LANES];
      int last_lane;
      int moved_left;
      int early_left;
      always @(posedge clk) begin
        if (!rst_n) begin
          last_lane  <= -1;
          moved_left <= 0;
          early_left <= 0;
        end else begin
          moved_left <= (moved_left > 0) ? moved_left - 1 : 0;
          early_left <= (early_left > 0) ? early_left - 1 : 0;
          for (int i = 0; i < N_LANES; i++) begin
            if (holder[i] && i != last_lane) begin
              last_lane <= i;
              if (last_lane >= 0) moved_left <= `BRM_HDR_WINDOW;
            end
          end
          if (m_evt_valid[s] && advance != '0) early_left <= `BRM_HDR_WINDOW;
        end
      end

      c_tm_early_lock_other_lane :
      cover property (disable iff (!rst_n) moved_left > 0 && early_left > 0);


      c_tm_slot_unlock :
      cover property (disable iff (!rst_n) locked[s] ##1 !locked[s]);

      // Set once the slot has lost its lock
      logic locked_q;
      logic unlocked_once;
      always @(posedge clk) begin
        locked_q <= locked[s];
        if (!rst_n) unlocked_once <= 1'b0;
        else if (locked_q && !locked[s]) unlocked_once <= 1'b1;
      end

      c_tm_slot_relock :
      cover property (disable iff (!rst_n) unlocked_once && !locked[s] ##1 locked[s]);
    end

    // A lane feeds at most one instance
    for (l = 0; l < N_LANES; l = l + 1) begin : g_lane
      wire [N_SLOTS-1:0] holders;
      for (s = 0; s < N_SLOTS; s = s + 1) begin : g_holder
        assign holders[s] = owner[s*N_LANES+l] | grant[s*N_LANES+l];
      end
      a_one_instance :
      assert property (disable iff (!rst_n) $onehot0(holders));
    end
  endgenerate

endmodule

bind brm_tm_distributor brm_tm_distributor_chk u_tm_distributor_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_link_tready(s_axis_link_tready),
    .m_link_tvalid(m_link_tvalid),
    .m_evt_valid(m_evt_valid),
    .m_evt_id(m_evt_id),
    .m_evt_offset(m_evt_offset),
    .m_evt_advance(m_evt_advance),
    .m_sched_valid(m_sched_valid),
    .m_sched_id(m_sched_id),
    .m_sched_offset(m_sched_offset),
    .ev_discard_cnt(ev_discard_cnt),
    .grant(grant),
    .owner(owner),
    .tm_pending(u_tm_error_pulses.pending_reg),
    .locked({
      g_slot[5].u_slot.locked_reg,
      g_slot[4].u_slot.locked_reg,
      g_slot[3].u_slot.locked_reg,
      g_slot[2].u_slot.locked_reg,
      g_slot[1].u_slot.locked_reg,
      g_slot[0].u_slot.locked_reg
    }),
    .ev_tm_error(ev_tm_error)
);
`default_nettype wire
