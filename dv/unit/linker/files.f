-Irtl
-Idv/checkers
-f rtl/brm_pf_front.f
dv/checkers/brm_linker_chk.sv
dv/unit/linker/tb_linker.sv
