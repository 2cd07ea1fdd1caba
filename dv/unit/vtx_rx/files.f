-Irtl
rtl/brm_vtx_rx.v
dv/unit/vtx_rx/tb_vtx_rx.sv
