-f rtl/brm.f
dv/models/fakeram7_64x256.v
dv/checkers/brm_tm_distributor_chk.sv
dv/checkers/brm_tm_collector_chk.sv
dv/checkers/brm_csr_chk.sv
dv/checkers/brm_spy_chk.sv
dv/tb/brm_tb_pkg.sv
dv/tb/brm_chip_pkg.sv
dv/tb/tb_chip.sv
