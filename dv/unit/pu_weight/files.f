-Irtl
-Idv/checkers
rtl/brm_pu_normalize.v
rtl/brm_pu_lane.v
rtl/brm_pu_sum.v
rtl/brm_pu_back.v
rtl/brm_pu_weight.v
dv/checkers/brm_pu_weight_chk.sv
dv/tb/brm_tb_pkg.sv
dv/unit/pu_weight/tb_pu_weight.sv
