# Spy memory port
[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . --top brm_spy_formal brm_counter.v brm_spy.v brm_spy_formal.sv
prep -top brm_spy_formal
setundef -undriven -anyseq

[files]
../../rtl/brm_defs.vh
../../rtl/brm_counter.v
../../rtl/brm_spy.v
brm_spy_formal.sv
