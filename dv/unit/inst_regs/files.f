-Irtl
-Idv/checkers
rtl/brm_counter.v
rtl/brm_inst_regs.v
dv/checkers/brm_inst_regs_chk.sv
dv/unit/inst_regs/tb_inst_regs.sv
