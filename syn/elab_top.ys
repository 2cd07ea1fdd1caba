read_slang -Irtl -f rtl/brm.f dv/models/fakeram7_64x256.v --blackboxed-module fakeram7_64x256 --top brm_top --blackboxed-module brm_instance
hierarchy -check -top brm_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
