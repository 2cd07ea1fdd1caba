-Irtl
-Idv/checkers
-f rtl/brm_regionizer.f
dv/checkers/brm_credit_chk.sv
dv/checkers/brm_crosspoint_chk.sv
dv/checkers/brm_ingress_chk.sv
dv/checkers/brm_concentrator_chk.sv
dv/checkers/brm_trunc_store_chk.sv
dv/checkers/brm_region_out_chk.sv
dv/checkers/brm_regionizer_chk.sv
dv/unit/regionizer/brm_region_model.sv
dv/unit/regionizer/tb_regionizer.sv
dv/unit/regionizer/tb_regionizer_load.sv
