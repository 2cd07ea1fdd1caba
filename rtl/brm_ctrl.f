rtl/brm_counter.v
rtl/brm_inst_regs.v
rtl/brm_csr.v
rtl/brm_ram_sp.v
rtl/brm_spy.v
