# Broome-PFC unit constraints, 400 MHz (ASAP7 time unit is 1 ps)

# The flow reads clk_period by name to set the ABC delay target
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# Input delays
# Unit inputs come from neighbouring units over top-level wiring, so 20% of
# the period is left to the driving flop, its output gates and that wiring.
set_input_delay -max 500 -clock clk $data_inputs
# A neighbour flop may drive the port directly, so no clock-to-output delay is
# credited for hold.
set_input_delay -min 0 -clock clk $data_inputs

# Output delays
# The receiving unit gets the same 20% for the wiring and its own gates
# ahead of its flops.
set_output_delay -max 500 -clock clk [all_outputs]
# The receiving flop may sit right at the port, so the output must be held
# for that flop's hold time (up to about 25 ps at the fast corner).
set_output_delay -min -25 -clock clk [all_outputs]

# Port drive and load, as the flow assumes for ABC (about four gate inputs)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
