#!/usr/bin/env bash
# Build the instance testbench and run one test: run_tb.sh <test> [plusargs]
set -euo pipefail
test=${1:?usage: run_tb.sh <test> [plusargs]}
shift
cd "$(dirname "$0")/../.."

top=tb_instance
build=${TB_BUILD:-build/tb}/instance
filelist=${TB_FILELIST:-dv/tb/instance.f}
seed=1
for arg in "$@"; do
  case $arg in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done

# Split the generated C++ and compile it at -O1: gcc spends tens of minutes on the
# unsplit -Os output of a whole instance, and the run is only a little slower.
mkdir -p "$build"
if [[ -z ${TB_NOBUILD:-} ]]; then
  verilator --binary --timing --assert -Irtl -Idv/checkers --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -O2 -j "${TB_JOBS:-$(nproc)}" \
    --output-split 20000 --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    -f "$filelist" --top-module "$top" --Mdir "$build" -o "V$top" \
    > "$build/build.log" 2>&1 || { tail -40 "$build/build.log"; exit 1; }
fi

"$build/V$top" +test="$test" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" \
  > "$build/$test.log" 2>&1 || { tail -60 "$build/$test.log"; exit 1; }
grep -E '^(coverage|latency|throughput|TEST PASSED)' "$build/$test.log"
