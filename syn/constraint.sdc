# Broome-PFC unit constraints, 400 MHz (ASAP7 time unit is 1 ps)

# The flow reads clk_period by name to set the ABC delay target
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# Port delays count from a clock leaf of this unit, because the neighbouring
# flop sits on the same clock tree. A delay from the ideal edge would give
# inputs the whole insertion delay for free at setup and take it away again
# at hold, and by a different amount at each corner. Before clock tree
# synthesis the leaf is at the ideal edge, and a unit without flops has none.
set leaf [lindex [all_registers -clock_pins] 0]
set reference {}
if { $leaf ne "" } {
  set reference [list -reference_pin $leaf]
}

# Input delays
# Unit inputs come from neighbouring units over top-level wiring, so 20% of
# the period is left to the driving flop, its output gates and that wiring.
set_input_delay -max 500 -clock clk {*}$reference $data_inputs
# For hold, the driving flop gives at least its clock-to-output delay (46.2 ps
# for DFFHQx4 at the fast corner), less 16 ps for the skew between its leaf
# and ours.
set_input_delay -min 30 -clock clk {*}$reference $data_inputs

# Output delays
# The receiving unit gets the same 20% for the wiring and its own gates
# ahead of its flops.
set_output_delay -max 500 -clock clk {*}$reference [all_outputs]
# For hold, the receiving flop may sit right at the port and needs its hold
# time (up to 27.6 ps for DFFHQx4 at the slow corner).
set_output_delay -min -28 -clock clk {*}$reference [all_outputs]

# Port drive and load, as the flow assumes for ABC (about four gate inputs)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
