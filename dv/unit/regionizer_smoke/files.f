-Irtl
-Idv/checkers
rtl/brm_region_filter.v
rtl/brm_ingress.v
rtl/brm_crosspoint.v
rtl/brm_concentrator.v
rtl/brm_trunc_store.v
rtl/brm_region_out.v
rtl/brm_regionizer.v
dv/checkers/brm_crosspoint_chk.sv
dv/checkers/brm_ingress_chk.sv
dv/checkers/brm_concentrator_chk.sv
dv/checkers/brm_trunc_store_chk.sv
dv/unit/regionizer_smoke/tb_regionizer_smoke.sv
