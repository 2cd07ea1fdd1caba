# Collector output, one task per lane
[tasks]
lane0
lane1
lane2
lane3
lane4
lane5

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
lane0: read_slang -I . --top brm_tm_collector_formal -G Lane=0 brm_tm_pulses.v brm_tm_collect_lane.v brm_tm_collector.v brm_tm_collector_formal.sv
lane1: read_slang -I . --top brm_tm_collector_formal -G Lane=1 brm_tm_pulses.v brm_tm_collect_lane.v brm_tm_collector.v brm_tm_collector_formal.sv
lane2: read_slang -I . --top brm_tm_collector_formal -G Lane=2 brm_tm_pulses.v brm_tm_collect_lane.v brm_tm_collector.v brm_tm_collector_formal.sv
lane3: read_slang -I . --top brm_tm_collector_formal -G Lane=3 brm_tm_pulses.v brm_tm_collect_lane.v brm_tm_collector.v brm_tm_collector_formal.sv
lane4: read_slang -I . --top brm_tm_collector_formal -G Lane=4 brm_tm_pulses.v brm_tm_collect_lane.v brm_tm_collector.v brm_tm_collector_formal.sv
lane5: read_slang -I . --top brm_tm_collector_formal -G Lane=5 brm_tm_pulses.v brm_tm_collect_lane.v brm_tm_collector.v brm_tm_collector_formal.sv
prep -top brm_tm_collector_formal

[files]
../../rtl/brm_defs.vh
../../rtl/brm_tm_pulses.v
../../rtl/brm_tm_collect_lane.v
../../rtl/brm_tm_collector.v
brm_tm_collector_formal.sv
