-Irtl
-Idv/checkers
rtl/brm_tm_pulses.v
rtl/brm_tm_collect_lane.v
rtl/brm_tm_collector.v
dv/checkers/brm_tm_collect_lane_chk.sv
dv/checkers/brm_tm_collector_chk.sv
dv/unit/tm_collector/tb_tm_collector.sv
