-Irtl
rtl/brm_ram_sp.v
dv/models/fakeram7_64x256.v
dv/unit/ram_sp/tb_ram_sp.sv
