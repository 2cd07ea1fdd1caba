#!/usr/bin/env bash
# Run one testbench binary and judge it by its exit code and closing line
name=$1; bin=$2; log=$3; shift 3
if [[ ! -x $bin ]]; then echo "FAIL $name (no binary)"; exit 1; fi
# A coverage build writes its data next to the log
"$bin" +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+"$(dirname "$log")/coverage.dat" "$@" \
  > "$log" 2>&1
rc=$?
if [[ $rc -ne 0 ]] || ! grep -q '^TEST PASSED' "$log"; then
  echo "FAIL $name (exit $rc)"; tail -20 "$log"; exit 1
fi
echo "PASS $name: $(grep '^TEST PASSED' "$log" | head -1 | cut -c13-)"
