-Irtl
-Idv/checkers
rtl/brm_weight_slot.v
rtl/brm_sort_layer.v
rtl/brm_sorter.v
rtl/brm_packer.v
dv/checkers/brm_sorter_chk.sv
dv/checkers/brm_packer_chk.sv
dv/unit/pipe_back_smoke/tb_pipe_back_smoke.sv
