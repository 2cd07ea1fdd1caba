`default_nettype none
`include "brm_defs.vh"

// Bound checker for brm_object_lane: the tau units read a frozen bank
module brm_object_lane_chk (
    input wire       clk,
    input wire       rst_n,
    input wire [7:0] bank_state,
    input wire [1:0] bank_shift,
    input wire       cone_start,
    input wire       mask_valid,
    input wire       tau_done
);

  localparam int STATE_W = 4;
  localparam int CAPTURE = 1;
  localparam int CONE = 2;
  localparam int WINDOW = `BRM_TAU_T_LAST_READ + 1 - `BRM_TAU_T_START;

  default clocking cb @(posedge clk);
  endclocking

  // Tau window of the cone bank, from the cone start to the tau done cycle.
  // A shift in a cycle changes the bank from the next one, so a shift in the
  // done cycle itself is allowed.
  logic       open_reg;
  logic       bank_reg;
  logic       moved_reg;
  logic [5:0] age_reg;

  wire        start_bank = bank_state[STATE_W+CONE];
  wire        bank = cone_start ? start_bank : bank_reg;
  wire        window = cone_start || open_reg;
  wire        moved = !cone_start && moved_reg;
  wire [3:0]  state = bank ? bank_state[STATE_W+:STATE_W] : bank_state[0+:STATE_W];
  wire [3:0]  other_state = bank ? bank_state[0+:STATE_W] : bank_state[STATE_W+:STATE_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg  <= 1'b0;
      bank_reg  <= 1'b0;
      moved_reg <= 1'b0;
      age_reg   <= '0;
    end else begin
      if (cone_start) begin
        open_reg  <= !tau_done;
        bank_reg  <= start_bank;
        moved_reg <= bank_shift[start_bank];
        age_reg   <= 6'd1;
      end else if (open_reg) begin
        open_reg  <= !tau_done;
        moved_reg <= moved_reg || bank_shift[bank_reg];
        age_reg   <= age_reg + 6'd1;
      end
    end
  end

  // Cone start
  a_start_one_cone_bank :
  assert property (disable iff (!rst_n) cone_start |->
                   $onehot({bank_state[CONE], bank_state[STATE_W+CONE]}));

  a_start_outside_window :
  assert property (disable iff (!rst_n) cone_start |-> !open_reg);

  // Every tau read falls in the window of a bank that has not shifted
  a_window_cone_state :
  assert property (disable iff (!rst_n) window |-> state[CONE]);

  a_window_frozen :
  assert property (disable iff (!rst_n) window |-> !moved);

  a_mask_in_window :
  assert property (disable iff (!rst_n) mask_valid |-> window && state[CONE] && !moved);

  a_done_in_window :
  assert property (disable iff (!rst_n) tau_done |-> open_reg && state[CONE] && !moved);

  a_window_length :
  assert property (disable iff (!rst_n) open_reg |-> age_reg <= 6'(WINDOW));

  // Cover points
  c_object_lane_capture_in_tau_window :
  cover property (disable iff (!rst_n) open_reg && other_state[CAPTURE]);

endmodule

bind brm_object_lane brm_object_lane_chk u_object_lane_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bank_state(u_capture.bank_state),
    .bank_shift({u_capture.g_bank[1].shift, u_capture.g_bank[0].shift}),
    .cone_start(cone_start),
    .mask_valid(mask_valid),
    .tau_done(tau_done)
);
`default_nettype wire
