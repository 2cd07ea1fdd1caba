-Irtl
-Idv/checkers
// The squares of the 144 lanes are loops of eight passes, which run eight
// times faster unrolled.
--unroll-count 8
rtl/brm_tau_cone.v
dv/checkers/brm_tau_cone_chk.sv
dv/unit/tau_cone/tb_tau_cone.sv
