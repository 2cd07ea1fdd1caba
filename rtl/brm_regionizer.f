-Irtl
rtl/brm_reset_copy.v
rtl/brm_strobe_copy.v
rtl/brm_region_filter.v
rtl/brm_ingress.v
rtl/brm_crosspoint.v
rtl/brm_concentrator.v
rtl/brm_trunc_store.v
rtl/brm_region_out.v
rtl/brm_regionizer.v
