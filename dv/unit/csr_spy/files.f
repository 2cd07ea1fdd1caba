-Irtl
-Idv/checkers
rtl/brm_counter.v
rtl/brm_reset_copy.v
rtl/brm_inst_regs.v
rtl/brm_ram_sp.v
rtl/brm_spy.v
rtl/brm_csr.v
dv/models/fakeram7_64x256.v
dv/checkers/brm_csr_chk.sv
dv/checkers/brm_inst_regs_chk.sv
dv/checkers/brm_spy_chk.sv
dv/unit/csr_spy/tb_csr_spy.sv
