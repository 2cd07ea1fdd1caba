# Configuration epochs of one instance
[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . --top brm_inst_regs_formal brm_counter.v brm_inst_regs.v brm_inst_regs_formal.sv
prep -top brm_inst_regs_formal

[files]
../../rtl/brm_defs.vh
../../rtl/brm_pu_tables.vh
../../rtl/brm_counter.v
../../rtl/brm_inst_regs.v
brm_inst_regs_formal.sv
