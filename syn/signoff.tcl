# Sign-off of a routed unit on extracted parasitics at every corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

# Parasitics
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

# Cells, core area, utilization, routed nets, unrouted flag
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] ni {CORE_WELLTAP CORE_SPACER} } {
    incr cells
    set area [expr { $area + double([$master getWidth]) * [$master getHeight] }]
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] }]
set routed 0
foreach net [$block getNets] {
  if { [$net getSigType] ni {POWER GROUND} && [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts [format "SIZE %d %.1f %.1f %d %d" $cells [expr { $core_area / $dbu / $dbu }] \
  [expr { 100.0 * $area / $core_area }] $routed [expr { ![design_is_routed -verbose] }]]

# Worst slack and path reports per corner
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner > $::env(REPORTS_DIR)/signoff_latency_$corner.rpt
  foreach delay {max min} {
    report_checks -scenes $corner -path_delay $delay -group_path_count 10 \
      -endpoint_path_count 1 -fields {slew cap fanout} -digits 1 \
      > $::env(REPORTS_DIR)/signoff_${delay}_$corner.rpt
    set path [lindex [find_timing_paths -scenes $corner -path_delay $delay] 0]
    puts [format "SLACK %s %s %.1f" $corner $delay [get_property $path slack]]
  }
}
