-Irtl
rtl/brm_object_capture.v
rtl/brm_jet_cone.v
rtl/brm_jet_sum.v
rtl/brm_jet_out.v
rtl/brm_tau_cone.v
rtl/brm_add_tree.v
rtl/brm_tau_sum.v
rtl/brm_tau_out.v
rtl/brm_object_lane.v
