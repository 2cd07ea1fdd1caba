-f rtl/brm.f
dv/models/fakeram7_64x256.v
dv/checkers/brm_tm_distributor_chk.sv
dv/checkers/brm_tm_collect_lane_chk.sv
dv/checkers/brm_tm_collector_chk.sv
dv/checkers/brm_csr_chk.sv
dv/checkers/brm_link_rx_chk.sv
dv/checkers/brm_event_seq_chk.sv
dv/checkers/brm_ingress_chk.sv
dv/checkers/brm_credit_chk.sv
dv/checkers/brm_crosspoint_chk.sv
dv/checkers/brm_concentrator_chk.sv
dv/checkers/brm_trunc_store_chk.sv
dv/checkers/brm_region_out_chk.sv
dv/checkers/brm_regionizer_chk.sv
dv/checkers/brm_linker_chk.sv
dv/checkers/brm_pf_front_chk.sv
dv/checkers/brm_pu_weight_chk.sv
dv/checkers/brm_sorter_chk.sv
dv/checkers/brm_packer_chk.sv
dv/checkers/brm_inst_regs_chk.sv
dv/checkers/brm_pu_monitor.sv
dv/checkers/brm_spy_chk.sv
dv/checkers/brm_object_capture_chk.sv
dv/checkers/brm_jet_cone_chk.sv
dv/checkers/brm_jet_sum_chk.sv
dv/checkers/brm_jet_out_chk.sv
dv/checkers/brm_tau_cone_chk.sv
dv/checkers/brm_tau_sum_chk.sv
dv/checkers/brm_tau_out_chk.sv
dv/tb/brm_jet_pkg.sv
dv/tb/brm_tau_pkg.sv
dv/tb/brm_tb_pkg.sv
dv/tb/brm_chip_pkg.sv
dv/tb/tb_instance.sv
dv/tb/tb_chip.sv
