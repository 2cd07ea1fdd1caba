-Irtl
-Idv/checkers
rtl/brm_pu_normalize.v
rtl/brm_pu_lane.v
rtl/brm_pu_sum.v
rtl/brm_pu_back.v
rtl/brm_pu_weight.v
rtl/brm_sort_layer.v
rtl/brm_sorter.v
rtl/brm_packer.v
dv/checkers/brm_pu_weight_chk.sv
dv/checkers/brm_sorter_chk.sv
dv/checkers/brm_packer_chk.sv
dv/unit/pipe_back_smoke/tb_pipe_back_smoke.sv
