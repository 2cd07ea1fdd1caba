rtl/brm_pu_normalize.v
rtl/brm_pu_lane.v
rtl/brm_pu_sum.v
rtl/brm_pu_back.v
rtl/brm_pu_weight.v
rtl/brm_sort_layer.v
rtl/brm_sorter.v
rtl/brm_packer.v
rtl/brm_region_pipe.v
