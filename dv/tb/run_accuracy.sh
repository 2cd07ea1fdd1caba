#!/usr/bin/env bash
# Accuracy test: instance run with an event dump, then the NumPy model on the dump
set -uo pipefail
name=${1:?usage: run_accuracy.sh <name> [plusargs]}
shift
cd "$(dirname "$0")/../.."

dump=${TB_BUILD:-${BUILD:-build}/tb}/instance/$name
rm -rf "$dump"
mkdir -p "$dump"

if ! TB_LOG="$dump/inst_accuracy.log" bash dv/tb/run_tb.sh inst_accuracy +dump="$dump" "$@" > "$dump/testbench.txt" 2>&1; then
  cat "$dump/testbench.txt"
  echo "FAIL $name: testbench"
  exit 1
fi
sed 's/^TEST PASSED /testbench passed /' "$dump/testbench.txt"

python3 dv/models/brm_pf_model.py "$dump" --name "$name" > "$dump/model.txt" 2>&1
rc=$?
cat "$dump/model.txt"
if [[ $rc -ne 0 ]] || ! grep -q "^PASS $name:" "$dump/model.txt"; then
  echo "FAIL $name: model comparison (exit $rc)"
  exit 1
fi
echo "TEST PASSED $(grep "^PASS $name:" "$dump/model.txt" | cut -c6-)"
