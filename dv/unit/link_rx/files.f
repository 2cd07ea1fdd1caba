-Irtl
rtl/brm_link_rx.v
dv/unit/link_rx/tb_link_rx.sv
