# Concentrator at the track, cluster and muon sizes
[tasks]
track
cluster
muon

[options]
mode prove

[engines]
abc pdr

[script]
track: read_slang -I . --top brm_concentrator_formal -G N_XP=12 -G N_SEL=4 brm_concentrator.v brm_concentrator_formal.sv
cluster: read_slang -I . --top brm_concentrator_formal -G N_XP=6 -G N_SEL=4 brm_concentrator.v brm_concentrator_formal.sv
muon: read_slang -I . --top brm_concentrator_formal -G N_XP=2 -G N_SEL=2 brm_concentrator.v brm_concentrator_formal.sv
prep -top brm_concentrator_formal

[files]
../../rtl/brm_defs.vh
../../rtl/brm_concentrator.v
brm_concentrator_formal.sv
