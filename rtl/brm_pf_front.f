rtl/brm_pipe_load.v
rtl/brm_link_lane.v
rtl/brm_min_tree.v
rtl/brm_linker.v
rtl/brm_pf_builder.v
rtl/brm_pf_front.v
