rtl/brm_weight_slot.v
rtl/brm_sort_layer.v
rtl/brm_sorter.v
rtl/brm_packer.v
rtl/brm_region_pipe.v
