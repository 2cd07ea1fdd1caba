# Crosspoint credits at two links by two regions
[tasks]
prove
prove_queue

[options]
mode prove

[engines]
abc pdr

[script]
prove: read_slang -I . --top brm_credit_formal -G IngressDepth=6 brm_ingress.v brm_crosspoint.v brm_credit_formal.sv
prove_queue: read_slang -I . --top brm_credit_formal brm_ingress.v brm_crosspoint.v brm_credit_formal.sv
prep -top brm_credit_formal

[files]
../../rtl/brm_defs.vh
../../rtl/brm_ingress.v
../../rtl/brm_crosspoint.v
brm_credit_formal.sv
