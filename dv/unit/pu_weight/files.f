-Irtl
-Idv/checkers
rtl/brm_pu_weight.v
dv/tb/brm_tb_pkg.sv
dv/unit/pu_weight/tb_pu_weight.sv
