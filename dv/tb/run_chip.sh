#!/usr/bin/env bash
# Chip testbench: run_chip.sh <mode> [plusargs], or run_chip.sh --build
set -euo pipefail
mode=${1:?usage: run_chip.sh <mode> [plusargs] | --build}
shift
cd "$(dirname "$0")/../.."

build=${CHIP_BUILD:-${BUILD:-build}/tb/chip}
seed=1
for arg in "$@"; do
  case $arg in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done

# brm_instance is verilated once as a hierarchical block and reused for all
# six instances (dv/tb/brm_hier.vlt). The file list and options, the -O0
# compile of the testbench module included, must stay those of run_tb.sh, so
# that the blocks' compiles come from the compiler cache.
jobs="-j ${TB_JOBS:-$(nproc)}"
[[ ${MAKEFLAGS:-} == *jobserver* ]] && jobs=""

# Coverage is built in as in run_tb.sh, and so is its own main
coverage=${TB_COVERAGE_FLAGS---coverage-line --coverage-user dv/coverage/scope.vlt}
build_tb() {
  rm -rf "$build/obj"
  mkdir -p "$build/obj"
  verilator --cc --exe --timing --assert -Irtl -Idv/checkers --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -O2 --hierarchical dv/tb/brm_hier.vlt $coverage \
    --output-split 100000 --output-split-cfuncs 2000 --unroll-count 4 \
    -f dv/tb/bench.f dv/tb/brm_main.cpp \
    --top-module tb_chip --Mdir "$build/obj" -o Vtb_chip > "$build/build.log" 2>&1 \
    && printf 'Vtb_chip___024root__%%.o: override %s\n' "OPT_FAST = -O0" \
      "VK_PCH_I_FAST = -include Vtb_chip__pch.h" > "$build/obj/tb_top.mk" \
    && echo "brm_main.o: CPPFLAGS += -DBRM_MODEL=Vtb_chip" >> "$build/obj/tb_top.mk" \
    && make $jobs -C "$build/obj" -f Vtb_chip.mk -f tb_top.mk \
      OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 >> "$build/build.log" 2>&1 \
    || { echo "FAIL build tb_chip"; tail -40 "$build/build.log"; rm -f "$build/obj/Vtb_chip"; exit 1; }
}

# Outside make, one build serves every mode and is redone only when a source
# is newer than the binary
stale() {
  local f
  [[ -x $build/obj/Vtb_chip ]] || return 0
  for f in dv/tb/bench.f dv/tb/brm_hier.vlt dv/tb/brm_main.cpp dv/coverage/scope.vlt $(grep -hv '^[-+]' dv/tb/bench.f) rtl/*.f rtl/*.v rtl/*.vh; do
    [[ -f $f && $f -nt $build/obj/Vtb_chip ]] && return 0
  done
  return 1
}

if [[ $mode == --build ]]; then build_tb; exit 0; fi
if [[ -z ${TB_NOBUILD:-} ]] && stale; then build_tb; fi
if [[ ! -x $build/obj/Vtb_chip ]]; then echo "FAIL $mode (no binary $build/obj/Vtb_chip)"; exit 1; fi

log=$build/$mode.log
"$build/obj/Vtb_chip" +test="$mode" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"${TB_COVERAGE:-$build/$mode.dat}" "$@" \
  > "$log" 2>&1 || { tail -60 "$log"; exit 1; }
grep -E '^(latency|events per lane|headers skipped|soft resets|DISCARDED|interrupt|tau words|generated taus|words of generated|TEST PASSED)' "$log"
grep -q '^TEST PASSED' "$log"
