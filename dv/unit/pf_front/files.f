-Irtl
-Idv/checkers
-f rtl/brm_pf_front.f
dv/checkers/brm_linker_chk.sv
dv/checkers/brm_pf_front_chk.sv
dv/unit/pf_front/tb_pf_front.sv
dv/unit/pf_front/tb_pf_front_sectors.sv
