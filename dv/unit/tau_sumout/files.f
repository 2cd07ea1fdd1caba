-Irtl
-Idv/checkers
rtl/brm_add_tree.v
rtl/brm_tau_sum.v
rtl/brm_tau_out.v
dv/checkers/brm_tau_sum_chk.sv
dv/checkers/brm_tau_out_chk.sv
dv/unit/tau_sumout/tb_tau_sumout.sv
