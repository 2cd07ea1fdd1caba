-Irtl
-Idv/checkers
rtl/brm_reset_copy.v
rtl/brm_strobe_copy.v
rtl/brm_event_seq.v
rtl/brm_link_rx.v
rtl/brm_vtx_rx.v
dv/checkers/brm_event_seq_chk.sv
dv/checkers/brm_link_rx_chk.sv
dv/unit/link_rx/tb_link_rx_frontend.sv
dv/unit/link_rx/tb_link_rx.sv
