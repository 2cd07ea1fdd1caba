#!/usr/bin/env bash
# Instance testbench: run_tb.sh <test> [plusargs], or run_tb.sh --build
set -euo pipefail
test=${1:?usage: run_tb.sh <test> [plusargs] | --build}
shift
cd "$(dirname "$0")/../.."

top=tb_instance
build=${TB_BUILD:-${BUILD:-build}/tb}/instance
filelist=${TB_FILELIST:-dv/tb/bench.f}
seed=1
for arg in "$@"; do
  case $arg in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done

# The instance and the region pipeline stages are verilated as hierarchical
# blocks (dv/tb/brm_hier.vlt). The C++ is split and compiled at -O1, because
# gcc takes tens of minutes over unsplit -Os output. The testbench module is
# one coroutine that no split can cut, so its own files are compiled at -O0.
# Loops of more than four passes stay loops, which nearly halves the C++ of the
# instance block. Under make the compiles share its job slots.
#
# run_chip.sh builds from the same file list with the same options, and the
# model class reaches brm_main.cpp through tb_top.mk rather than -CFLAGS, so
# the second build takes most block compiles from the compiler cache. Keep the
# two scripts in step.
jobs="-j ${TB_JOBS:-$(nproc)}"
[[ ${MAKEFLAGS:-} == *jobserver* ]] && jobs=""

# Line, branch and cover-point coverage is built in unless TB_COVERAGE_FLAGS is
# set empty. dv/tb/brm_main.cpp replaces --main so that the data is written
# while the hierarchical blocks still exist.
coverage=${TB_COVERAGE_FLAGS---coverage-line --coverage-user dv/coverage/scope.vlt}
build_tb() {
  rm -rf "$build"
  mkdir -p "$build"
  verilator --cc --exe --timing --assert -Irtl -Idv/checkers --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -O2 --hierarchical dv/tb/brm_hier.vlt $coverage \
    --output-split 100000 --output-split-cfuncs 2000 --unroll-count 4 \
    -f "$filelist" dv/tb/brm_main.cpp \
    --top-module "$top" --Mdir "$build" -o "V$top" > "$build/build.log" 2>&1 \
    && printf 'V%s___024root__%%.o: override %s\n' "$top" "OPT_FAST = -O0" \
      "$top" "VK_PCH_I_FAST = -include V${top}__pch.h" > "$build/tb_top.mk" \
    && echo "brm_main.o: CPPFLAGS += -DBRM_MODEL=V$top" >> "$build/tb_top.mk" \
    && make $jobs -C "$build" -f "V$top.mk" -f tb_top.mk \
      OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 >> "$build/build.log" 2>&1 \
    || { echo "FAIL build $top"; tail -40 "$build/build.log"; rm -f "$build/V$top"; exit 1; }
}

if [[ $test == --build ]]; then build_tb; exit 0; fi
if [[ -z ${TB_NOBUILD:-} ]]; then build_tb; fi
if [[ ! -x $build/V$top ]]; then echo "FAIL $test (no binary $build/V$top)"; exit 1; fi

# Runs of one test that may go in parallel name their own log and data
log=${TB_LOG:-$build/$test.log}
"$build/V$top" +test="$test" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"${TB_COVERAGE:-$build/$test.dat}" "$@" \
  > "$log" 2>&1 || { tail -60 "$log"; exit 1; }
grep -E '^(coverage|latency|throughput|TEST PASSED)' "$log"
