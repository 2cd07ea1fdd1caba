-Irtl
-Idv/checkers
-f rtl/brm_pipe.f
dv/checkers/brm_pu_weight_chk.sv
dv/checkers/brm_sorter_chk.sv
dv/checkers/brm_packer_chk.sv
dv/unit/sorter/tb_sorter.sv
dv/unit/sorter/tb_pipe_back.sv
