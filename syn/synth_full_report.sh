#!/usr/bin/env bash
# Netlist, cell count and slow-corner timing of the full-size synthesis
set -u
cd "$(dirname "$0")/.."
root=$PWD
export TMPDIR=/tmp

build=$root/${SYNTH_FULL_BUILD:-build/synth_full}
summary=$build/summary.txt
: > "$summary"
failed=0

# Parts
parts=()
for entry in top:brm_top instance:brm_instance regionizer:brm_regionizer; do
  part=${entry%%:*}
  top=${entry#*:}
  netlist=$build/$part/results/asap7/$top/base/1_2_yosys.v
  read -r _ status seconds < "$build/$part/status.txt" 2> /dev/null || status=none
  peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$build/$part/time.txt" 2> /dev/null)
  if [ "$status" != 0 ] || [ ! -s "$netlist" ]; then
    echo "FAIL synth-full $part: synthesis did not finish (status $status)" | tee -a "$summary"
    failed=1
    continue
  fi
  printf "PART %s: %d s, peak %d MB\n" "$part" "$seconds" $((peak / 1024)) | tee -a "$summary"
  parts+=("$netlist")
done
if [ -s "$build/memory_stop.txt" ]; then
  cat "$build/memory_stop.txt" | tee -a "$summary"
  failed=1
fi
[ -s "$build/seconds.txt" ] && echo "RUN $(cat "$build/seconds.txt") s, peak of the whole run $(cat "$build/peak_mb.txt") MB" \
  | tee -a "$summary"
[ $failed -eq 0 ] || exit 1

# One netlist, then the count with every copy
merged=$build/brm_top.v
python3 syn/merge_netlists.py "$merged" "${parts[@]}" | tee -a "$summary" || exit 1
python3 syn/merge_netlists.py "$build/brm_instance.v" "${parts[@]:1}" > /dev/null || exit 1
python3 syn/count_cells.py "$merged" brm_top > "$build/cells.txt" || exit 1
python3 syn/count_cells.py "$merged" brm_instance > "$build/cells_instance.txt" || exit 1
grep '^TOTAL' "$build/cells.txt" "$build/cells_instance.txt" | sed 's/^[^:]*://' | tee -a "$summary"

# Slow-corner timing, chip-level units first
for top in brm_tm_distributor brm_tm_collector brm_csr brm_regionizer brm_instance; do
  bash syn/sta_full.sh "$merged" $top "$build/sta_$top" | tee -a "$summary"
  [ "${PIPESTATUS[0]}" -eq 0 ] || failed=1
done

# The whole instance does not fit in 10 GB, so it is also timed with the
# regionizer as a black box, from the top and instance parts alone.
python3 syn/merge_netlists.py "$build/instance_boxed.v" "${parts[@]:0:2}" > /dev/null || exit 1
bash syn/sta_full.sh "$build/instance_boxed.v" brm_instance "$build/sta_brm_instance_boxed" \
  | tee -a "$summary"
[ "${PIPESTATUS[0]}" -eq 0 ] || failed=1
exit $failed
