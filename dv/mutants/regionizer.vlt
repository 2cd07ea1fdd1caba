`verilator_config

// Regionizer modules with rows in mutants.tsv, kept out of line in mutant builds
no_inline -module "brm_ingress"
no_inline -module "brm_region_filter"
no_inline -module "brm_crosspoint"
no_inline -module "brm_concentrator"
no_inline -module "brm_trunc_store"
