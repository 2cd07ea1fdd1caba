#!/usr/bin/env bash
# Netlist, cell count, fanout and slow-corner timing of the full-size synthesis
set -u -o pipefail
cd "$(dirname "$0")/.."
root=$PWD
export TMPDIR=/tmp

build=${SYNTH_FULL_BUILD:-${BUILD:-build}/synth_full}
[[ $build == /* ]] || build=$root/$build
summary=$build/summary.txt
: > "$summary"
failed=0

# Parts, all three by default (synth_full_report.sh instance regionizer)
wanted=" ${*:-top instance regionizer} "
declare -A netlists
for entry in top:brm_top instance:brm_instance regionizer:brm_regionizer; do
  part=${entry%%:*}
  top=${entry#*:}
  [[ $wanted == *" $part "* ]] || continue
  netlist=$build/$part/results/asap7/$top/base/1_2_yosys.v
  read -r _ status seconds < "$build/$part/status.txt" 2> /dev/null || status=none
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$build/$part/time.txt" 2> /dev/null)
  if [ "$status" != 0 ] || [ ! -s "$netlist" ]; then
    echo "FAIL synth-full $part: synthesis did not finish (status $status)" | tee -a "$summary"
    failed=1
    continue
  fi
  printf "PART %s: %d s, peak %d MB\n" "$part" "$seconds" $((peak / 1024)) | tee -a "$summary"
  netlists[$part]=$netlist
done
if [ -s "$build/memory_stop.txt" ]; then
  cat "$build/memory_stop.txt" | tee -a "$summary"
  failed=1
fi
[ -s "$build/seconds.txt" ] && echo "RUN $(cat "$build/seconds.txt") s, peak of the whole run $(cat "$build/peak_mb.txt") MB" \
  | tee -a "$summary"
[ $failed -eq 0 ] || exit 1
top=${netlists[top]:-}
instance=${netlists[instance]:-}
regionizer=${netlists[regionizer]:-}

# One netlist per top, then the count with every copy
if [ -n "$top" ] && [ -n "$instance" ] && [ -n "$regionizer" ]; then
  python3 syn/merge_netlists.py "$build/brm_top.v" "$top" "$instance" "$regionizer" | tee -a "$summary" || exit 1
  python3 syn/count_cells.py "$build/brm_top.v" brm_top > "$build/cells.txt" || exit 1
  grep '^TOTAL' "$build/cells.txt" | tee -a "$summary"
fi
if [ -n "$instance" ] && [ -n "$regionizer" ]; then
  python3 syn/merge_netlists.py "$build/brm_instance.v" "$instance" "$regionizer" > /dev/null || exit 1
  python3 syn/count_cells.py "$build/brm_instance.v" brm_instance > "$build/cells_instance.txt" || exit 1
  grep '^TOTAL' "$build/cells_instance.txt" | tee -a "$summary"
fi

# Each timing run reads the netlist of its own part, because OpenSTA keeps
# every module of the file it reads. The rest of the instance is timed with
# the regionizer as a black box. The whole instance needs about 17 GB, so it
# is timed only when SYNTH_FULL_STA names brm_instance, with
# SYNTH_FULL_MEMORY_GB raised to match.
timed=()
# The top part instantiates the boxed instance with parameters, which
# OpenSTA does not read, so each chip-level unit is cut out of it first.
if [ -n "$top" ]; then
  for module in brm_tm_distributor brm_tm_collector brm_csr brm_object_lane; do
    python3 syn/extract_netlist.py "$top" "$module" "$build/$module.v" || exit 1
    timed+=("$build/$module.v $module")
  done
fi
[ -n "$regionizer" ] && timed+=("$regionizer brm_regionizer")
if [ -n "$instance" ]; then
  python3 syn/merge_netlists.py "$build/instance_boxed.v" $top "$instance" > /dev/null || exit 1
  timed+=("$build/instance_boxed.v brm_instance_boxed")
fi
if [ -f "$build/brm_instance.v" ] && [ -n "$instance" ] && [ -n "$regionizer" ]; then
  if [[ " ${SYNTH_FULL_STA:-} " == *" brm_instance "* ]]; then
    timed+=("$build/brm_instance.v brm_instance")
  else
    echo "SKIP sta brm_instance: the whole instance needs about 17 GB and is timed only when SYNTH_FULL_STA names it" \
      | tee -a "$summary"
  fi
fi

# Largest flop-driven fanouts of one instance, counted through the hierarchy
libs=$(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" UNIT=brm_top \
  UNIT_FILES=rtl/brm_ram_sp.v WORK_HOME="$build/fanout_flow" print-LIB_FILES | sed -n 's/^LIB_FILES: *//p')
if [ -f "$build/brm_instance.v" ] && [ -n "$instance" ]; then
  python3 syn/fanout.py "$build/brm_instance.v" brm_instance 20 $libs --port rst_n \
    > "$build/fanout_instance.txt" && grep -q '^PORT' "$build/fanout_instance.txt" \
    || { echo "FAIL synth-full fanout: no fanout report" | tee -a "$summary"; failed=1; }
  tee -a "$summary" < "$build/fanout_instance.txt"

  # Regionizer ports with logic on both sides
  if ! python3 syn/boundary.py "$build/brm_instance.v" brm_instance u_regionizer $libs --skip clk \
    > "$build/boundary_regionizer.txt"; then
    echo "FAIL synth-full boundary: no boundary report" | tee -a "$summary"
    failed=1
  elif grep -q '^RESULT 0 ' "$build/boundary_regionizer.txt"; then
    tee -a "$summary" < "$build/boundary_regionizer.txt"
    echo "PASS boundary brm_regionizer" | tee -a "$summary"
  else
    tee -a "$summary" < "$build/boundary_regionizer.txt"
    echo "FAIL boundary brm_regionizer: ports with logic on both sides" | tee -a "$summary"
    failed=1
  fi
fi

# Slow-corner timing, chip-level units first. SYNTH_FULL_STA names the
# modules to time, every one listed above by default.
for entry in "${timed[@]}"; do
  read -r netlist module <<< "$entry"
  [ -z "${SYNTH_FULL_STA:-}" ] || [[ " $SYNTH_FULL_STA " == *" $module "* ]] || continue
  bash syn/sta_full.sh "$netlist" "${module%_boxed}" "$build/sta_$module" | tee -a "$summary"
  [ "${PIPESTATUS[0]}" -eq 0 ] || failed=1
done
exit $failed
