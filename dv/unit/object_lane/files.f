-Irtl
-Idv/checkers
-f rtl/brm_object.f
dv/checkers/brm_object_capture_chk.sv
dv/checkers/brm_jet_cone_chk.sv
dv/checkers/brm_jet_sum_chk.sv
dv/checkers/brm_jet_out_chk.sv
dv/checkers/brm_object_lane_chk.sv
dv/tb/brm_jet_pkg.sv
dv/tb/brm_tau_pkg.sv
dv/unit/object_lane/tb_object_lane.sv
