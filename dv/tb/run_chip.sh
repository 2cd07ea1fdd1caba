#!/usr/bin/env bash
# Chip testbench: run_chip.sh <chip_random|chip_config|chip_reset|chip_errors|chip_spy|chip_spy_reset> [plusargs]
set -euo pipefail
mode=${1:?usage: run_chip.sh <mode> [plusargs]}
shift
cd "$(dirname "$0")/../.."

build=${CHIP_BUILD:-build/tb/chip}
seed=1
for arg in "$@"; do
  case $arg in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done

# One build serves every mode; it is redone only when a source is newer than the binary
mkdir -p "$build"
sources="dv/tb/chip.f $(grep -hv '^[-+]' dv/tb/chip.f) $(ls rtl/*.f rtl/*.v rtl/*.vh)"
stale=0
[[ -x $build/obj/Vtb_chip ]] || stale=1
if [[ $stale == 0 ]]; then
  for f in $sources; do
    [[ -f $f && $f -nt $build/obj/Vtb_chip ]] && { stale=1; break; }
  done
fi
if [[ $stale == 1 ]]; then
  verilator --binary --timing --assert -Irtl -Idv/checkers --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -O2 -j "${TB_JOBS:-$(nproc)}" \
    --output-split 20000 --output-split-cfuncs 2000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    -f dv/tb/chip.f --top-module tb_chip \
    --Mdir "$build/obj" -o Vtb_chip > "$build/build.log" 2>&1 || { tail -40 "$build/build.log"; exit 1; }
fi

log=$build/$mode.log
"$build/obj/Vtb_chip" +test="$mode" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" \
  > "$log" 2>&1 || { tail -60 "$log"; exit 1; }
grep -E '^(latency|events per lane|headers skipped|DISCARDED|TEST PASSED)' "$log"
grep -q '^TEST PASSED' "$log"
