-Irtl
-Idv/checkers
-f rtl/brm_jet.f
dv/checkers/brm_jet_capture_chk.sv
dv/checkers/brm_jet_cone_chk.sv
dv/checkers/brm_jet_sum_chk.sv
dv/checkers/brm_jet_out_chk.sv
dv/tb/brm_jet_pkg.sv
dv/unit/jet_lane/tb_jet_lane.sv
