# Regionizer slice at two links by two regions, one task per property and
# watched crosspoint
[tasks]
delivery_link0_region0
delivery_link0_region1
delivery_link1_region0
delivery_link1_region1
order_link0_region0
order_link0_region1
order_link1_region0
order_link1_region1

[options]
mode prove

[engines]
abc pdr

[script]
delivery_link0_region0: read_slang -I . --top brm_region_slice_formal -G ProveOrder=0 -G WatchLink=0 -G WatchRegion=0 brm_region_filter.v brm_ingress.v brm_crosspoint.v brm_concentrator.v brm_trunc_store.v brm_region_slice_formal.sv
delivery_link0_region1: read_slang -I . --top brm_region_slice_formal -G ProveOrder=0 -G WatchLink=0 -G WatchRegion=1 brm_region_filter.v brm_ingress.v brm_crosspoint.v brm_concentrator.v brm_trunc_store.v brm_region_slice_formal.sv
delivery_link1_region0: read_slang -I . --top brm_region_slice_formal -G ProveOrder=0 -G WatchLink=1 -G WatchRegion=0 brm_region_filter.v brm_ingress.v brm_crosspoint.v brm_concentrator.v brm_trunc_store.v brm_region_slice_formal.sv
delivery_link1_region1: read_slang -I . --top brm_region_slice_formal -G ProveOrder=0 -G WatchLink=1 -G WatchRegion=1 brm_region_filter.v brm_ingress.v brm_crosspoint.v brm_concentrator.v brm_trunc_store.v brm_region_slice_formal.sv
order_link0_region0: read_slang -I . --top brm_region_slice_formal -G ProveOrder=1 -G WatchLink=0 -G WatchRegion=0 brm_region_filter.v brm_ingress.v brm_crosspoint.v brm_concentrator.v brm_trunc_store.v brm_region_slice_formal.sv
order_link0_region1: read_slang -I . --top brm_region_slice_formal -G ProveOrder=1 -G WatchLink=0 -G WatchRegion=1 brm_region_filter.v brm_ingress.v brm_crosspoint.v brm_concentrator.v brm_trunc_store.v brm_region_slice_formal.sv
order_link1_region0: read_slang -I . --top brm_region_slice_formal -G ProveOrder=1 -G WatchLink=1 -G WatchRegion=0 brm_region_filter.v brm_ingress.v brm_crosspoint.v brm_concentrator.v brm_trunc_store.v brm_region_slice_formal.sv
order_link1_region1: read_slang -I . --top brm_region_slice_formal -G ProveOrder=1 -G WatchLink=1 -G WatchRegion=1 brm_region_filter.v brm_ingress.v brm_crosspoint.v brm_concentrator.v brm_trunc_store.v brm_region_slice_formal.sv
prep -top brm_region_slice_formal
# The concentrator's rotation reads past its vector, which leaves x bits that
# the AIG writer refuses. We turn them into free inputs, which can only widen
# what the solver may try.
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/brm_defs.vh
../../rtl/brm_region_filter.v
../../rtl/brm_ingress.v
../../rtl/brm_crosspoint.v
../../rtl/brm_concentrator.v
../../rtl/brm_trunc_store.v
brm_region_slice_formal.sv
