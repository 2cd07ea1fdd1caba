#!/usr/bin/env bash
# Place and route each unit with the ORFS flow on ASAP7 and sign it off at both corners
set -u
cd "$(dirname "$0")/.."
root=$PWD

# abc hangs when TMPDIR is a long path
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL pnr: FLOW_HOME does not point at the OpenROAD flow"; exit 1
fi
for tool in yosys openroad; do
  command -v "$tool" > /dev/null || { echo "FAIL pnr: $tool not found"; exit 1; }
done

build=${PNR_BUILD:-build/pnr}
export NUM_CORES=${PNR_JOBS:-2}

# Unit list, with parameters from the synthesis table
table=syn/pnr_units.txt
[ -s "$table" ] || { echo "FAIL pnr: $table missing"; exit 1; }
[ -s syn/units.txt ] || { echo "FAIL pnr: syn/units.txt missing"; exit 1; }
declare -A params limit
listed=()
while read -r name seconds; do
  limit[$name]=$seconds
  listed+=("$name")
done < <(grep -v -e '^#' -e '^[[:space:]]*$' "$table")
while read -r name param _; do
  params[$name]=$param
done < <(grep -v -e '^#' -e '^[[:space:]]*$' syn/units.txt)

units=("$@")
[ ${#units[@]} -gt 0 ] || units=("${listed[@]}")

# Sources of a unit: the block file list that names it
unit_files() {
  local list
  list=$(grep -l -x "rtl/$1.v" rtl/*.f | grep -v -x rtl/brm.f | head -1)
  [ -n "$list" ] || return 1
  grep -v -e '^-' -e '^+' -e '^[[:space:]]*$' "$list"
}

flow_variable() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr.mk" \
    "${vars[@]}" "print-$1" | sed -n "s/^$1: *//p"
}

run_unit() {
  local unit=$1
  local module=${unit%%.*}
  local dir=$root/$build/$unit
  local result=$dir/result.txt
  local time_limit=${PNR_TIMEOUT:-${limit[$unit]:-3600}}
  local started=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"

  local files
  if [ ! -f "rtl/$module.v" ] || ! files=$(unit_files "$module"); then
    echo "FAIL $unit: rtl/$module.v missing or in no rtl/*.f list" > "$result"; return
  fi
  local top_params=""
  local param=${params[$unit]:--}
  [ "$param" = - ] || top_params=$(tr ',=' '  ' <<< "$param")
  vars=(UNIT="$module" UNIT_FILES="$(echo $files)" WORK_HOME="$dir"
        VERILOG_TOP_PARAMS="$top_params")

  # Synthesis through detailed routing. The flow's rules are not safe under
  # parallel make, so the job server of a calling make is not passed on.
  timeout "$time_limit" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$FLOW_HOME" \
    DESIGN_CONFIG="$root/syn/pnr.mk" "${vars[@]}" route > "$dir/flow.log" 2>&1
  local status=$?
  local base=asap7/$module/base
  local odb=$dir/results/$base/5_route.odb
  local drc_report=$dir/reports/$base/5_route_drc.rpt
  if [ $status -ne 0 ] || [ ! -s "$odb" ]; then
    local reason="flow failed"
    [ $status -eq 124 ] && reason="flow timed out after $time_limit s"
    local stage
    stage=$(ls -t "$dir/logs/$base" 2>/dev/null | head -1)
    local first_error
    first_error=$(grep -h -m1 -E "^\[?ERROR|Error:|\*\*\* " "$dir/logs/$base"/*.log "$dir/flow.log" \
      2>/dev/null | head -1 | cut -c1-150)
    echo "FAIL $unit: $reason${stage:+ in $stage}${first_error:+ ($first_error)}," \
      "$((SECONDS - started)) s" > "$result"
    return
  fi
  if [ ! -f "$drc_report" ]; then
    echo "FAIL $unit: no router DRC report, $((SECONDS - started)) s" > "$result"; return
  fi
  local drc
  drc=$(grep -c "violation type" "$drc_report")

  # Sign-off timing on extracted parasitics
  cat > "$dir/signoff.tcl" <<EOF
suppress_msg 1212
define_corners WC BC
foreach lib {$(flow_variable WC_LIB_FILES)} {
  read_liberty -corner WC \$lib
}
foreach lib {$(flow_variable BC_LIB_FILES)} {
  read_liberty -corner BC \$lib
}
read_db $odb
read_sdc $root/syn/constraint.sdc
set_propagated_clock [all_clocks]
source $(flow_variable PLATFORM_DIR)/setRC.tcl

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $(flow_variable RCX_RULES)
write_spef $dir/route.spef
read_spef $dir/route.spef

set unrouted [expr { [design_is_routed -verbose] ? 0 : 1 }]

# Cells and utilization, tap and filler cells left out
set block [ord::get_db_block]
set cells 0
set cell_area 0.0
foreach inst [\$block getInsts] {
  set master [\$inst getMaster]
  if { [\$master getType] in {CORE_WELLTAP CORE_SPACER} } {
    continue
  }
  incr cells
  set cell_area [expr { \$cell_area + double([\$master getWidth]) * [\$master getHeight] }]
}
set core [\$block getCoreArea]
set utilization [expr { 100.0 * \$cell_area / (double([\$core dx]) * [\$core dy]) }]

# Worst setup and hold slack per corner
set slacks {}
foreach corner {WC BC} {
  foreach delay {max min} {
    report_checks -scenes \$corner -path_delay \$delay -group_path_count 10 \\
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 \\
      > $dir/\${delay}_[string tolower \$corner].rpt
    set worst [find_timing_paths -scenes \$corner -path_delay \$delay -group_path_count 1]
    if { [llength \$worst] == 0 } {
      lappend slacks none
    } else {
      lappend slacks [format %.1f [get_property [lindex \$worst 0] slack]]
    }
  }
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $dir/drv.rpt

puts [format "RESULT %d %.1f %d %s" \$cells \$utilization \$unrouted [join \$slacks]]
EOF
  timeout 1800 openroad -no_init -no_splash -exit "$dir/signoff.tcl" > "$dir/signoff.log" 2>&1
  status=$?

  local line
  line=$(grep '^RESULT ' "$dir/signoff.log" | tail -1)
  if [ $status -ne 0 ] || [ -z "$line" ]; then
    echo "FAIL $unit: no sign-off report (see $build/$unit/signoff.log)," \
      "$((SECONDS - started)) s" > "$result"; return
  fi
  local cells utilization unrouted setup_wc hold_wc setup_bc hold_bc
  read -r _ cells utilization unrouted setup_wc hold_wc setup_bc hold_bc <<< "$line"

  # Pass criteria
  local problems=()
  [ "$unrouted" = 0 ] || problems+=("unrouted nets")
  [ "$drc" = 0 ] || problems+=("$drc DRC violations")
  local slack
  for slack in "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc"; do
    if ! [[ $slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      problems+=("unconstrained corner")
      break
    fi
  done
  awk -v a="$setup_wc" -v b="$setup_bc" 'BEGIN { exit !(a < 0 || b < 0) }' \
    && problems+=("negative setup slack")
  awk -v a="$hold_wc" -v b="$hold_bc" 'BEGIN { exit !(a < 0 || b < 0) }' \
    && problems+=("negative hold slack")
  local verdict=PASS
  [ ${#problems[@]} -eq 0 ] || verdict=FAIL
  local list
  list=$(IFS=,; echo "${problems[*]:-}")
  printf "%s %s: cells %s, utilization %s%%, setup %s/%s ps, hold %s/%s ps (WC/BC), DRC %s, %d s%s\n" \
    "$verdict" "$unit" "$cells" "$utilization" "$setup_wc" "$setup_bc" "$hold_wc" "$hold_bc" \
    "$drc" $((SECONDS - started)) "${list:+, ${list//,/, }}" > "$result"
}

# Results of an earlier run must not stand in for a unit this run misses
for unit in "${units[@]}"; do
  rm -f "$root/$build/$unit/result.txt"
done

# One unit at a time, because the router takes every core it is given
for unit in "${units[@]}"; do
  echo "START $unit ($(date +%H:%M:%S))"
  run_unit "$unit"
  cat "$root/$build/$unit/result.txt" 2>/dev/null
done

echo
failed=0
for unit in "${units[@]}"; do
  result=$root/$build/$unit/result.txt
  if [ -s "$result" ]; then
    cat "$result"
    grep -q '^PASS ' "$result" || failed=1
  else
    echo "FAIL $unit: no result"
    failed=1
  fi
done
exit $failed
