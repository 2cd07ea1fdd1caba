rtl/brm_tm_pulses.v
rtl/brm_tm_lane.v
rtl/brm_tm_slot.v
rtl/brm_tm_distributor.v
rtl/brm_tm_collect_lane.v
rtl/brm_tm_collector.v
