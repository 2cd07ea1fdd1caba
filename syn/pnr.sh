#!/usr/bin/env bash
# Layout of units through the ORFS flow, signed off at both corners
set -u
cd "$(dirname "$0")/.."
root=$PWD

# abc hangs when TMPDIR is a long path
export TMPDIR=/tmp TERM=${TERM:-dumb}

# Units run side by side, each with PNR_JOBS threads, as many at a time as
# PNR_PARALLEL allows and as fit in PNR_MEMORY_GB by the memory column of the
# list. By default the threads of all units together fill the cores, and the
# budget is the machine's memory less 2 GB for everything else.
cores=$(nproc)
export NUM_CORES=${PNR_JOBS:-2}
if ! [[ $NUM_CORES =~ ^[1-9][0-9]*$ ]]; then
  echo "FAIL pnr: PNR_JOBS must be a whole number of threads, not '$NUM_CORES'"
  exit 1
fi
parallel=${PNR_PARALLEL:-$(( cores / NUM_CORES > 0 ? cores / NUM_CORES : 1 ))}
memory_budget_gb=${PNR_MEMORY_GB:-$(awk '/^MemTotal:/ {print int($2 / 1048576) - 2}' /proc/meminfo)}
for setting in "PNR_PARALLEL $parallel" "PNR_MEMORY_GB $memory_budget_gb"; do
  read -r name value <<< "$setting"
  if ! [[ $value =~ ^[1-9][0-9]*$ ]]; then
    echo "FAIL pnr: $name must be a whole number above 0, not '$value'"
    exit 1
  fi
done
build=${PNR_BUILD:-${BUILD:-build}/pnr}
[[ $build == /* ]] || build=$root/$build

if [ ! -f "${FLOW_HOME:-}/Makefile" ]; then
  echo "FAIL pnr: FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi

# PNR_STAGE=grt stops each unit after global routing. PNR_RESUME=1 keeps a
# unit's build folder and goes on from the last stage that finished there,
# for example after a stop at grt or after a detailed router was stopped.
stage=${PNR_STAGE:-route}
resume=${PNR_RESUME:-0}

report_only=0
if [ "${1:-}" = --report ]; then
  report_only=1
  shift
fi
units=()
declare -A named
for unit in "$@"; do
  [ -n "${named[$unit]+set}" ] || units+=("$unit")
  named[$unit]=1
done
[ $# -gt 0 ] || mapfile -t units < <(awk '!/^#/ && NF { print $1 }' syn/pnr_units.txt)

# The flow's floorplan rules break under parallel make, so the job server of
# a calling make is not passed on. The flow's own timing reports after each
# step are left out, because the sign-off below times every unit, and on a
# unit with thousands of ports one of those reports takes a quarter of an
# hour.
flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$FLOW_HOME"
      DESIGN_CONFIG="$root/syn/config.mk" SKIP_REPORT_METRICS=1)

# A step under a time-out, stopped with the run. timeout runs the flow in a
# process group of its own, so an interrupt of the run does not reach it.
timed() {
  local seconds=$1 log=$2 pid status
  shift 2
  timeout "$seconds" "$@" > "$log" 2>&1 &
  pid=$!
  trap 'kill -TERM $pid 2> /dev/null; wait $pid; exit 1' TERM INT
  wait $pid
  status=$?
  trap - TERM INT
  return $status
}

# Each step's exit status is kept beside its log, so that a report never
# reads the layout or the sign-off of an earlier run as this run's.
run_unit() {
  local unit=$1 module=${1%%.*} dir=$build/$1
  local list params limit utilization pins density
  list=$(grep -l -x "rtl/$module.v" rtl/*.f | grep -v -x rtl/brm.f | head -1)
  params=$(awk -v u="$unit" '$1 == u && $2 != "-" { gsub(/[,=]/, " ", $2); print $2 }' syn/units.txt)
  read -r limit _ utilization pins density <<< "$(awk -v u="$unit" '$1 == u { print $2, $3, $4, $5, $6 }' syn/pnr_units.txt)"
  [ "$resume" = 1 ] || rm -rf "$dir"
  mkdir -p "$dir"
  rm -f "$dir/flow.status" "$dir/signoff.status" "$dir/signoff.log"
  if [ -z "$list" ]; then
    echo "ERROR rtl/$module.v is in no block file list" > "$dir/flow.log"
    echo 1 > "$dir/flow.status"
    return
  fi
  local vars=(UNIT="$module" WORK_HOME="$dir" VERILOG_TOP_PARAMS="$params"
        UNIT_FILES="$(grep -v -e '^[-+]' -e '^[[:space:]]*$' "$list" | tr '\n' ' ')")
  [ "${utilization:--}" = - ] || vars+=(CORE_UTILIZATION="$utilization")
  case $pins in
    spread) vars+=(FOOTPRINT_TCL="$root/syn/spread_pins.tcl") ;;
    tight) vars+=(FOOTPRINT_TCL="$root/syn/spread_pins.tcl" PIN_TRACK_STEP=1) ;;
    slice) vars+=(FOOTPRINT_TCL="$root/syn/spread_pins.tcl" PIN_TRACK_STEP=1 PIN_ORDER=slice) ;;
  esac
  [ "${density:--}" = - ] || vars+=(PLACE_DENSITY="$density")

  local status=0 seconds=${PNR_TIMEOUT:-${limit:-3600}}
  [ "$resume" = 1 ] && [ -f "$dir/flow.log" ] && mv "$dir/flow.log" "$dir/flow.$(date +%s).log"
  timed "$seconds" "$dir/flow.log" "${flow[@]}" "${vars[@]}" "$stage" || status=$?
  if [ $status = 124 ]; then
    echo "ERROR time-out after $seconds s" >> "$dir/flow.log"
  fi
  echo $status > "$dir/flow.status"
  [ $status = 0 ] && [ "$stage" = route ] || return
  status=0
  timed 1800 "$dir/signoff.log" "${flow[@]}" "${vars[@]}" run RUN_SCRIPT="$root/syn/signoff.tcl" \
    RUN_LOG_NAME_STEM=6_signoff || status=$?
  echo $status > "$dir/signoff.status"
}

slack() {
  awk -v c="$2" -v d="$3" '$1 == "SLACK" && $2 == c && $3 == d { s = $4 } END { print s }' "$1"
}

# One line per unit from its flow, DRC and sign-off reports
report_unit() {
  local unit=$1 module=${1%%.*} dir=$build/$1
  local log=$dir/signoff.log drc_report=$dir/reports/asap7/${1%%.*}/base/5_route_drc.rpt
  if [ ! -d "$dir" ]; then
    echo "FAIL $unit: not run"
    return 1
  fi
  if [ "$(cat "$dir/flow.status" 2> /dev/null)" != 0 ] ||
     [ ! -s "$dir/results/asap7/$module/base/5_route.odb" ]; then
    echo "FAIL $unit: no routed layout, flow exit $(cat "$dir/flow.status" 2> /dev/null || echo unknown)," \
      "$(grep -s -h -m1 -E '^\[?ERROR|Error:' "$dir"/logs/asap7/*/base/*.log "$dir/flow.log" | tail -1 | cut -c1-120)"
    return 1
  fi
  if [ "$(cat "$dir/signoff.status" 2> /dev/null)" != 0 ]; then
    echo "FAIL $unit: sign-off exit $(cat "$dir/signoff.status" 2> /dev/null || echo unknown)," \
      "$(grep -s -h -m1 -E '^\[?ERROR|Error:' "$log" | cut -c1-120)"
    return 1
  fi
  if [ ! -f "$drc_report" ] || [ ! -s "$log" ]; then
    echo "FAIL $unit: router DRC report or sign-off log missing"
    return 1
  fi

  local cells core_area utilization routed unrouted drc setup_wc hold_wc setup_bc hold_bc
  read -r _ cells core_area utilization routed unrouted <<< "$(grep '^SIZE ' "$log" | tail -1)"
  drc=$(grep -c 'violation type' "$drc_report")
  setup_wc=$(slack "$log" WC max) hold_wc=$(slack "$log" WC min)
  setup_bc=$(slack "$log" BC max) hold_bc=$(slack "$log" BC min)
  local value number='^-?[0-9]+(\.[0-9]+)?$'
  for value in "$cells" "$core_area" "$utilization" "$routed" "$unrouted" \
               "$setup_wc" "$hold_wc" "$setup_bc" "$hold_bc"; do
    if ! [[ $value =~ $number ]]; then
      echo "FAIL $unit: SIZE or SLACK line of signoff.log missing or unparsed"
      return 1
    fi
  done

  local verdict=PASS
  if [ "$unrouted" != 0 ] || [ "$drc" != 0 ] || awk -v list="$setup_wc $hold_wc $setup_bc $hold_bc" \
      'BEGIN { n = split(list, s, " "); for (i = 1; i <= n; i++) if (s[i] + 0 < 0) exit 0; exit 1 }'; then
    verdict=FAIL
  fi
  echo "$verdict $unit: cells $cells, core $core_area um2, utilization $utilization%," \
    "setup $setup_wc/$setup_bc ps, hold $hold_wc/$hold_bc ps (WC/BC), routed nets $routed," \
    "unrouted $unrouted, DRC $drc"
  [ $verdict = PASS ]
}

# After PNR_STAGE=grt, a unit passes when the flow got through global routing
report_stage() {
  local unit=$1 module=${1%%.*} dir=$build/$1
  if [ "$(cat "$dir/flow.status" 2> /dev/null)" = 0 ] &&
     [ -s "$dir/results/asap7/$module/base/5_1_grt.odb" ]; then
    echo "STOP $unit after $stage"
  else
    echo "FAIL $unit: no global routing, flow exit $(cat "$dir/flow.status" 2> /dev/null || echo unknown)," \
      "$(grep -s -h -m1 -E '^\[?ERROR|Error:' "$dir"/logs/asap7/*/base/*.log "$dir/flow.log" | tail -1 | cut -c1-120)"
    return 1
  fi
}

available_gb() {
  awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo
}

# Units start longest limit first, so that they do not hold up the end of
# the run. The first unit of that order whose memory figure fits the budget
# beside the units running starts, once the machine has that much memory
# available. A unit larger than the whole budget runs alone, once the budget
# is available.
limit_of() { awk -v u="$1" '$1 == u { print $2 }' syn/pnr_units.txt; }
memory_of() {
  local need
  need=$(awk -v u="$1" '$1 == u { print $3 }' syn/pnr_units.txt)
  [[ $need =~ ^[0-9]+$ ]] && echo "$need" || echo 4
}
if [ $report_only = 0 ]; then
  trap 'kill -TERM $(jobs -p) 2> /dev/null; wait; exit 1' TERM INT
  mapfile -t queue < <(for index in "${!units[@]}"; do
    printf "%s %s %s\n" "$(limit_of "${units[$index]}")" "$index" "${units[$index]}"
  done | sort -k1,1nr -k2,2n | cut -d' ' -f3)
  declare -A reserved
  while [ ${#queue[@]} -gt 0 ]; do
    running=0
    held=0
    for pid in $(jobs -rp); do
      running=$((running + 1))
      held=$((held + ${reserved[$pid]:-0}))
    done
    pick=-1
    if [ $running -lt "$parallel" ]; then
      for index in "${!queue[@]}"; do
        need=$(memory_of "${queue[$index]}")
        if [ $running -eq 0 ] && [ "$need" -gt "$memory_budget_gb" ]; then
          need=$memory_budget_gb
        fi
        if [ $((held + need)) -le "$memory_budget_gb" ] && [ "$(available_gb)" -ge "$need" ]; then
          pick=$index
          break
        fi
      done
    fi
    if [ $pick -lt 0 ]; then
      # a unit has to end, or other work give memory back, first
      sleep 10
      continue
    fi
    unit=${queue[$pick]}
    queue=("${queue[@]:0:$pick}" "${queue[@]:$((pick + 1))}")
    need=$(memory_of "$unit")
    echo "START $unit ($(date +%H:%M:%S), $NUM_CORES threads, ${need} GB)"
    (
      run_unit "$unit"
      if [ "$stage" = route ]; then
        echo "DONE $unit ($(date +%H:%M:%S)): $(report_unit "$unit")"
      else
        echo "DONE $unit ($(date +%H:%M:%S)): $(report_stage "$unit")"
      fi
    ) &
    reserved[$!]=$need
    sleep 5
  done
  wait
  trap - TERM INT
  echo
fi

# One line per unit, in the order of the list
failed=0
if [ "$stage" != route ]; then
  for unit in "${units[@]}"; do
    report_stage "$unit" || failed=1
  done
  exit $failed
fi

# A full run also checks that every module of rtl/ is laid out under its own
# name or stood for by units of the list (syn/pnr_cover.txt)
in_list() { awk -v u="$1" '!/^#/ && $1 == u { found = 1 } END { exit !found }' syn/pnr_units.txt; }
if [ $# -eq 0 ]; then
  for file in rtl/brm_*.v; do
    module=$(basename "$file" .v)
    in_list "$module" && continue
    cover=$(awk -v m="$module" '!/^#/ && $1 == m { $1 = ""; print }' syn/pnr_cover.txt)
    if [ -z "$cover" ]; then
      echo "FAIL $module: neither in syn/pnr_units.txt nor in syn/pnr_cover.txt"
      failed=1
      continue
    fi
    [ "$cover" = " container" ] && continue
    laid=0
    for unit in $cover; do
      [ "$unit" = macro ] && continue
      if in_list "$unit"; then
        laid=1
      else
        echo "FAIL $module: $unit, which stands for it, is not in syn/pnr_units.txt"
        failed=1
      fi
    done
    if [ $laid = 0 ]; then
      echo "FAIL $module: no unit of syn/pnr_units.txt stands for it"
      failed=1
    fi
  done
fi
for unit in "${units[@]}"; do
  report_unit "$unit" || failed=1
done
exit $failed
