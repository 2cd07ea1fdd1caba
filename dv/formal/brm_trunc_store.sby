# Truncating store at a cap of two with two inputs, 2-bit pT and 2-bit keys
# BRM_DEFS_VH is predefined so that the narrow widths below replace the shared header
[tasks]
ranks
counts

[options]
mode prove

[engines]
abc pdr

[script]
ranks: read_slang -I . -D BRM_DEFS_VH -D BRM_PT_W=2 -D BRM_KEY_W=2 -D BRM_PAYLOAD_W=2 -D BRM_ROBJ_W=5 -D BRM_DROP_W=9 -D BRM_LATE_W=3 -D BRM_CAP_TRK=2 -D BRM_CONC_TRK=2 --top brm_trunc_store_formal -G CAP=2 -G N_IN=2 -G COUNTS=0 brm_trunc_store.v brm_trunc_store_formal.sv
counts: read_slang -I . -D BRM_DEFS_VH -D BRM_PT_W=2 -D BRM_KEY_W=2 -D BRM_PAYLOAD_W=2 -D BRM_ROBJ_W=5 -D BRM_DROP_W=9 -D BRM_LATE_W=3 -D BRM_CAP_TRK=2 -D BRM_CONC_TRK=2 --top brm_trunc_store_formal -G CAP=2 -G N_IN=2 -G RANKS=0 brm_trunc_store.v brm_trunc_store_formal.sv
prep -top brm_trunc_store_formal

[files]
../../rtl/brm_defs.vh
../../rtl/brm_trunc_store.v
brm_trunc_store_formal.sv
