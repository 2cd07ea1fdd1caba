-Irtl
-Idv/checkers
rtl/brm_counter.v
rtl/brm_inst_regs.v
rtl/brm_csr.v
dv/checkers/brm_csr_chk.sv
dv/checkers/brm_inst_regs_chk.sv
dv/unit/csr/tb_csr.sv
