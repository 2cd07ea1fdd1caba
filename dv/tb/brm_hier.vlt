`verilator_config

// Verilate each of these once and reuse it for every instance or jet lane.
// The region pipeline itself is left out because its SECTOR parameter would
// make six blocks of it, and so is the sorter, whose bound checker reads its
// fetch registers, which a hierarchical block hides. For the same reason the
// object lane's own checker, which reads its units' state, is bound only in
// the object lane testbench.
hier_block -module "brm_instance"
hier_block -module "brm_linker"
hier_block -module "brm_pf_builder"
hier_block -module "brm_object_lane"
