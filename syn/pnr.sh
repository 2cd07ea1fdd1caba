#!/usr/bin/env bash
# Layout of units through the ORFS flow, signed off at both corners
set -u
cd "$(dirname "$0")/.."
root=$PWD

# abc hangs when TMPDIR is a long path
export TMPDIR=/tmp TERM=${TERM:-dumb}
export NUM_CORES=${PNR_JOBS:-2}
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
units=("$@")
[ $# -gt 0 ] || mapfile -t units < <(awk '!/^#/ && NF { print $1 }' syn/pnr_units.txt)

# The flow's floorplan rules break under parallel make, so the job server of
# a calling make is not passed on.
flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -C "$FLOW_HOME"
      DESIGN_CONFIG="$root/syn/config.mk")

run_unit() {
  local unit=$1 module=${1%%.*} dir=$build/$1
  local list params limit utilization pins density
  list=$(grep -l -x "rtl/$module.v" rtl/*.f | grep -v -x rtl/brm.f | head -1)
  params=$(awk -v u="$unit" '$1 == u && $2 != "-" { gsub(/[,=]/, " ", $2); print $2 }' syn/units.txt)
  read -r limit utilization pins density <<< "$(awk -v u="$unit" '$1 == u { print $2, $3, $4, $5 }' syn/pnr_units.txt)"
  [ "$resume" = 1 ] || rm -rf "$dir"
  mkdir -p "$dir"
  [ -n "$list" ] || return
  local vars=(UNIT="$module" WORK_HOME="$dir" VERILOG_TOP_PARAMS="$params"
        UNIT_FILES="$(grep -v -e '^[-+]' -e '^[[:space:]]*$' "$list" | tr '\n' ' ')")
  [ "${utilization:--}" = - ] || vars+=(CORE_UTILIZATION="$utilization")
  case $pins in
    spread) vars+=(FOOTPRINT_TCL="$root/syn/spread_pins.tcl") ;;
    tight) vars+=(FOOTPRINT_TCL="$root/syn/spread_pins.tcl" PIN_TRACK_STEP=1) ;;
  esac
  [ "${density:--}" = - ] || vars+=(PLACE_DENSITY="$density")

  local status=0
  [ "$resume" = 1 ] && [ -f "$dir/flow.log" ] && mv "$dir/flow.log" "$dir/flow.$(date +%s).log"
  timeout "${PNR_TIMEOUT:-${limit:-3600}}" "${flow[@]}" "${vars[@]}" "$stage" > "$dir/flow.log" 2>&1 || status=$?
  if [ $status = 124 ]; then
    echo "ERROR time-out after ${PNR_TIMEOUT:-${limit:-3600}} s" >> "$dir/flow.log"
  fi
  [ $status = 0 ] && [ "$stage" = route ] || return
  timeout 1800 "${flow[@]}" "${vars[@]}" run RUN_SCRIPT="$root/syn/signoff.tcl" RUN_LOG_NAME_STEM=6_signoff > "$dir/signoff.log" 2>&1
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
  if [ ! -s "$dir/results/asap7/$module/base/5_route.odb" ]; then
    echo "FAIL $unit: no routed layout," \
      "$(grep -s -h -m1 -E '^\[?ERROR|Error:' "$dir"/logs/asap7/*/base/*.log "$dir/flow.log" | tail -1 | cut -c1-120)"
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

failed=0
for unit in "${units[@]}"; do
  if [ $report_only = 0 ]; then
    echo "START $unit ($(date +%H:%M:%S))"
    run_unit "$unit"
    if [ "$stage" != route ]; then
      echo "STOP $unit after $stage ($(date +%H:%M:%S))"
      continue
    fi
  fi
  report_unit "$unit" || failed=1
done
exit $failed
