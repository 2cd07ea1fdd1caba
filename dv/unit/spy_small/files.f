// Spy testbench at the reduced size of layout, 5 links on 2 macros
-GNLinks=5
-Irtl
-Idv/checkers
rtl/brm_counter.v
rtl/brm_ram_sp.v
rtl/brm_spy.v
dv/models/fakeram7_64x256.v
dv/checkers/brm_spy_chk.sv
dv/unit/spy/tb_spy.sv
