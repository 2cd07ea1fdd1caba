-Irtl
-Idv/checkers
rtl/brm_event_seq.v
dv/checkers/brm_event_seq_chk.sv
dv/unit/event_seq/tb_event_seq.sv
