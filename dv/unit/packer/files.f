-Irtl
-Idv/checkers
rtl/brm_packer.v
dv/checkers/brm_packer_chk.sv
dv/unit/packer/tb_packer.sv
