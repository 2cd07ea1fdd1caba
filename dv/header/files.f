-Irtl
rtl/brm_counter.v
rtl/brm_reset_copy.v
rtl/brm_ram_sp.v
rtl/brm_spy.v
rtl/brm_inst_regs.v
rtl/brm_csr.v
dv/models/fakeram7_64x256.v
dv/header/tb_header.sv
