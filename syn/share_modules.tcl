# Canonicalize hook of the full-size synthesis: one module per parameter set
set elaborated $::env(RESULTS_DIR)/1_0_elaborated.rtlil
set shared $::env(RESULTS_DIR)/1_0_shared.rtlil
write_rtlil $elaborated
exec python3 $::env(BRM_ROOT)/syn/share_modules.py $elaborated $shared >@ stdout
design -reset
read_rtlil $shared
hierarchy -check -top $::env(DESIGN_NAME)
file delete $elaborated
