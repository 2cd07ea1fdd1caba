#!/usr/bin/env bash
# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build/elab"
export TMPDIR=/tmp
status=0

# The six instances are identical, so the instance is read whole once and the
# chip top is read around it with the instance as a black box
for part in ${1:-instance top}; do
  log=$build/elab/yosys_$part.log
  if [[ ! -f syn/elab_$part.ys ]]; then echo "FAIL elab $part (no script)"; status=1; continue; fi
  if ! yosys -q -l "$log" -s "syn/elab_$part.ys" > /dev/null 2>&1; then
    echo "FAIL elab $part"; grep -E "ERROR|rror:|Assert|latch|loop" "$log" | head -20; status=1; continue
  fi
  if grep -qiE "^warning|found logic loop|conflicting drivers|has no driver" "$log"; then
    echo "FAIL elab $part (warnings)"; grep -iE "warning|loop|driver" "$log" | head -20; status=1; continue
  fi
  echo "PASS elab brm_$part"
done
exit $status
