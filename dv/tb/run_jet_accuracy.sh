#!/usr/bin/env bash
# Jet accuracy test: jet lane run with a jet dump, then the NumPy jet model on the dump
set -euo pipefail
name=${1:?usage: run_jet_accuracy.sh <name> [plusargs]}
shift
cd "$(dirname "$0")/../.."

build=${BUILD:-build}
bin=$build/object_lane/Vtb_object_lane
dump=$build/$name.dump
log=$build/$name.log

seed=1
events=+events=2000
for arg in "$@"; do
  case $arg in
    +seed=*) seed=${arg#+seed=} ;;
    +events=*) events=$arg ;;
  esac
done

if [[ ! -x $bin ]]; then
  echo "FAIL $name (no binary $bin)"
  exit 1
fi

# A dump left from an earlier run must never reach the model
rm -f "$dump"
if ! "$bin" +test=accuracy +jet_dump="$dump" "$events" +seed="$seed" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"${TB_COVERAGE:-$build/$name.dat}" "$@" > "$log" 2>&1 \
  || ! grep -q '^TEST PASSED' "$log"; then
  tail -40 "$log"
  echo "FAIL $name: testbench"
  exit 1
fi
sed -n 's/^TEST PASSED /testbench passed /p' "$log"

# Every setting asked for must show in the dump, or the bench has ignored it
settings=(jet_seed jet_cone)
header=$(grep -m1 '^event ' "$dump" || true)
for arg in "$@"; do
  for i in "${!settings[@]}"; do
    [[ $arg == +${settings[i]}=* ]] || continue
    value=$(awk -v field=$((i + 4)) '{print $field}' <<< "$header")
    if [[ $value != "${arg#*=}" ]]; then
      echo "TEST FAILED jet accuracy: the dump has ${settings[i]} '${value}', the run asked for ${arg#*=}"
      exit 1
    fi
  done
done

python3 dv/models/brm_jet_model.py "$dump"
