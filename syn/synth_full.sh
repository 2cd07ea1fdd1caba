#!/usr/bin/env bash
# Full-size synthesis of brm_top with the hierarchy kept
set -u
cd "$(dirname "$0")/.."
root=$PWD

# abc hangs when TMPDIR is a long path
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FAIL synth-full: FLOW_HOME does not point at the OpenROAD flow"; exit 1
fi
for tool in yosys sta python3 pstree; do
  command -v "$tool" > /dev/null || { echo "FAIL synth-full: $tool not found"; exit 1; }
done

build=${SYNTH_FULL_BUILD:-${BUILD:-build}/synth_full}
[[ $build == /* ]] || build=$root/$build
memory_limit_gb=${SYNTH_FULL_MEMORY_GB:-10}
time_limit=${SYNTH_FULL_TIMEOUT:-10800}
mkdir -p "$build"

# Parts to run, all three by default (synth_full.sh instance regionizer)
wanted=" ${*:-instance regionizer top} "

# Three parts, each synthesized once: the regionizer, the instance around it
# and the chip top around the instance. The three run side by side.
files=$(grep -h -v -e '^-' -e '^+' -e '^[[:space:]]*$' rtl/brm.f rtl/brm_*.f | sort -u)

run_part() {
  local part=$1 top=$2 boxes=$3
  local dir=$build/$part
  [[ $wanted == *" $part "* ]] || return 0
  local started=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  /usr/bin/time -v -o "$dir/time.txt" timeout "$time_limit" \
    make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
    UNIT="$top" UNIT_FILES="$(echo $files)" WORK_HOME="$dir" VERILOG_TOP_PARAMS= \
    SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 SYNTH_BLACKBOXES="$boxes" \
    SYNTH_CANONICALIZE_TCL="$root/syn/share_modules.tcl" BRM_ROOT="$root" \
    "$dir/results/asap7/$top/base/1_2_yosys.v" > "$dir/flow.log" 2>&1
  local status=$?
  echo "$part $status $((SECONDS - started))" > "$dir/status.txt"
}

# Stop the whole run when its resident memory passes the limit
tree_pids() {
  pstree -lp "$1" 2> /dev/null | grep -o '([0-9]*)' | tr -d '()'
}

watch_memory() {
  local peak=0 total
  while kill -0 "$1" 2> /dev/null; do
    total=$(tree_pids "$1" | xargs -r ps -o rss= -p 2> /dev/null \
      | awk '{sum += $1} END {print int(sum / 1024)}')
    if [ "${total:-0}" -gt "$peak" ]; then
      peak=$total
      echo "$peak" > "$build/peak_mb.txt"
    fi
    if [ "${total:-0}" -gt $((memory_limit_gb * 1024)) ]; then
      echo "FAIL synth-full: resident memory $total MB over $memory_limit_gb GB, stopped" \
        | tee "$build/memory_stop.txt"
      tree_pids "$1" | xargs -r kill 2> /dev/null
      return
    fi
    sleep 5
  done
}

rm -f "$build/seconds.txt" "$build/peak_mb.txt" "$build/memory_stop.txt"
started=$SECONDS
(
  run_part instance brm_instance brm_regionizer &
  run_part regionizer brm_regionizer "" &
  run_part top brm_top brm_instance &
  wait
) &
lanes=$!
watch_memory $lanes &
wait $lanes
echo "$((SECONDS - started))" > "$build/seconds.txt"

exec bash syn/synth_full_report.sh $wanted
