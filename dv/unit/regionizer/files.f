-Irtl
-f rtl/brm_regionizer.f
dv/checkers/brm_credit_chk.sv
dv/unit/regionizer/brm_region_model.sv
dv/unit/regionizer/tb_regionizer.sv
