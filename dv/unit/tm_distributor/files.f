-Irtl
-Idv/checkers
rtl/brm_tm_pulses.v
rtl/brm_tm_lane.v
rtl/brm_tm_slot.v
rtl/brm_tm_distributor.v
dv/checkers/brm_tm_distributor_chk.sv
dv/unit/tm_distributor/tb_tm_distributor.sv
