#!/usr/bin/env bash
# Slow-corner timing of one module of the full-size netlist: sta_full.sh NETLIST TOP DIR
set -u
cd "$(dirname "$0")/.."
root=$PWD
netlist=$1 top=$2 dir=$3
memory_limit_gb=${SYNTH_FULL_MEMORY_GB:-10}
mkdir -p "$dir"

libs=$(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" UNIT=brm_top \
  UNIT_FILES=rtl/brm_ram_sp.v WORK_HOME="$dir/flow" print-LIB_FILES | sed -n 's/^LIB_FILES: *//p')
[ -n "$libs" ] || { echo "FAIL sta $top: no liberty files"; exit 1; }
cat > "$dir/timing.tcl" <<TCL
suppress_msg 1212
foreach lib {$libs} {
  read_liberty \$lib
}
read_verilog $netlist
link_design $top
read_sdc $root/syn/constraint.sdc

# Reset nets get their buffer tree only at placement, so until then we time
# data pins alone and leave out every path from a reset port.
set reset_ports [get_ports -quiet {rst_n cfg_rst_n presetn}]
if { [llength \$reset_ports] > 0 } {
  set_false_path -from \$reset_ports
}

report_checks -path_delay max -slack_max 200 -group_path_count 1000 -endpoint_path_count 1 \\
  -fields {fanout} -digits 1 > $dir/paths.rpt
report_checks -path_delay max -group_path_count 200 -format end -digits 1 > $dir/endpoints.rpt
report_tns -digits 1

set worst [find_timing_paths -path_delay max -group_path_count 1]
puts "CELLS [llength [get_cells -hierarchical *]]"
if { [llength \$worst] == 0 } {
  puts "RESULT none none none"
} else {
  set path [lindex \$worst 0]
  puts [format "RESULT %.1f %s %s" [get_property \$path slack] \\
    [get_full_name [get_property \$path startpoint]] \\
    [get_full_name [get_property \$path endpoint]]]
}
TCL

prlimit --as=$((memory_limit_gb * 1024 * 1024 * 1024)) /usr/bin/time -v -o "$dir/time.txt" \
  sta -no_init -no_splash -exit "$dir/timing.tcl" > "$dir/timing.log" 2>&1
status=$?
line=$(grep '^RESULT ' "$dir/timing.log" | tail -1)
peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$dir/time.txt")
elapsed=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$dir/time.txt")
if [ $status -ne 0 ] || [ -z "$line" ]; then
  echo "FAIL sta $top: no timing result (status $status, $elapsed, peak $((${peak:-0} / 1024)) MB)"
  exit 1
fi
read -r _ slack start end <<< "$line"
under=$(grep -c '^Startpoint:' "$dir/paths.rpt")
if ! [[ $slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
  echo "FAIL sta $top: no constrained path"
  exit 1
fi
verdict=PASS
awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && verdict=FAIL
echo "$verdict sta $top: slack $slack ps, $start -> $end, $under endpoints under 200 ps, $elapsed, peak $((${peak:-0} / 1024)) MB"
[ $verdict = PASS ]
