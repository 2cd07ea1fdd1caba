rtl/brm_link_rx.v
rtl/brm_vtx_rx.v
rtl/brm_event_seq.v
