#!/usr/bin/env bash
# Gate-level test in Verilator
set -u
cd "$(dirname "$0")/../.."
usage="usage: run_gate.sh instance|instance_pipe|instance_regionizer|UNIT <netlist> [plusargs]"
bench=${1:?$usage}
netlist=${2:?$usage}
shift 2
build=${GATE_BUILD:-${BUILD:-build}/gate}/$bench
jobs=${GATE_JOBS:-2}
memory_limit_gb=${GATE_MEMORY_GB:-10}
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ]; then echo "FAIL gate $bench: FLOW_HOME not set"; exit 1; fi
if [ ! -s "$netlist" ]; then echo "FAIL gate $bench: no netlist $netlist"; exit 1; fi

# Source lines of a file list, with its nested lists read in place
expand_list() {
  local line
  while read -r line; do
    case $line in
      -f\ *) expand_list < "${line#-f }" ;;
      [-+]* | "") ;;
      *) echo "$line" ;;
    esac
  done
}

# A unit name runs the unit testbench of dv/unit/UNIT with the netlist in place
# of its RTL. instance_pipe and instance_regionizer run the instance testbench
# with the netlist of brm_region_pipe in sector 0, or of brm_regionizer, and the
# RTL everywhere else.
if [ "$bench" = instance ]; then
  top=tb_instance
  sources="dv/tb/brm_tb_pkg.sv dv/tb/tb_instance.sv"
elif [ "$bench" = instance_pipe ] || [ "$bench" = instance_regionizer ]; then
  top=tb_instance
elif [ -f "dv/unit/$bench/files.f" ]; then
  # No bound checkers, because they read registers that synthesis renames,
  # and no load testbench, because it reads regionizer nets. The RTL below the
  # unit stays in for a bench that drives such a module itself (brm_tm_pulses),
  # and so do testbench packages such as the jet model.
  top=tb_$bench
  unit_files=$(expand_list < "dv/unit/$bench/files.f")
  sources=$(grep '^dv/' <<< "$unit_files" | grep -v -e '^dv/checkers/' -e 'tb_regionizer_load\.sv$' | tr '\n' ' ')
  rtl_sources=$(grep '^rtl/.*\.v$' <<< "$unit_files" | grep -v -x "rtl/brm_$bench.v" | tr '\n' ' ')
else
  echo "FAIL gate: unknown bench $bench"; exit 1
fi

rm -rf "$build"
mkdir -p "$build"
build_path=$(cd "$build" && pwd)
libraries=""

# Cell models from the liberty functions, because Verilator does not take the
# UDP tables of the platform's flop models
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
yosys -q -l "$build/cells.log" -p "read_liberty -ignore_miss_func \
  $lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz; write_verilog -noattr $build/cells.v" \
  || { echo "FAIL gate $bench: cell models"; exit 1; }

# Build
if [ "$bench" = instance_pipe ] || [ "$bench" = instance_regionizer ]; then
  # Every netlist module takes a gate_ prefix, so that it cannot meet an RTL
  # module or a bound checker of the same name
  sed -E 's/^module brm_/module gate_brm_/; s/^([[:space:]]+)brm_([A-Za-z0-9_]+ )/\1gate_brm_\2/' \
    "$netlist" > "$build/gate_netlist.v"
  expand_list < dv/tb/bench.f > "$build/instance_files.txt"
  if [ "$bench" = instance_pipe ]; then
    # The RTL pipeline is renamed, and dv/gate/region_pipe_swap.v picks one of
    # the two by sector. The pile-up monitor reads pipeline nets, so it is left out.
    sed -E 's/^module brm_region_pipe\b/module brm_region_pipe_rtl/' rtl/brm_region_pipe.v \
      > "$build/brm_region_pipe_rtl.v"
    dropped="rtl/brm_region_pipe.v dv/checkers/brm_pu_monitor.sv"
    added="$build/gate_netlist.v $build/brm_region_pipe_rtl.v dv/gate/region_pipe_swap.v"
    netlist_top=$build/gate_netlist.v
  else
    # The netlist top keeps its own name, and the RTL and checkers below it are left out
    sed -i -E 's/^module gate_brm_regionizer\b/module brm_regionizer/' "$build/gate_netlist.v"
    dropped=""
    for unit in regionizer region_filter ingress crosspoint concentrator trunc_store region_out; do
      dropped="$dropped rtl/brm_$unit.v"
    done
    for checker in ingress credit crosspoint concentrator trunc_store region_out regionizer; do
      dropped="$dropped dv/checkers/brm_${checker}_chk.sv"
    done

    # The regionizer netlist is too big to be read whole by every verilation,
    # so it is cut below its top. Each ingress and each region output variant
    # is verilated from its own modules into a library, and the top-level
    # build reads only the library wrappers and the rest of the netlist.
    python3 dv/gate/split_netlist.py "$build/gate_netlist.v" brm_regionizer "$build/split" \
      > "$build/split.log" || { echo "FAIL gate $bench: netlist split"; exit 1; }
    rm "$build/gate_netlist.v"
    netlist_top=$build/split/brm_regionizer.v
    added=$netlist_top
    while read -r block; do
      added="$added $build/lib/$block/$block.sv"
      libraries="$libraries $build_path/lib/$block/lib$block.a"
    done < "$build/split/blocks.txt"
  fi
  for file in $dropped; do
    grep -q -x "$file" "$build/instance_files.txt" || { echo "FAIL gate $bench: $file not in dv/tb/bench.f"; exit 1; }
  done
  grep -v -x -F -f <(tr ' ' '\n' <<< "$dropped" | grep .) "$build/instance_files.txt" > "$build/files.f"
  printf '%s\n' "$build/cells.v" $added >> "$build/files.f"

  # Each netlist module of over 20,000 lines that the top-level build reads
  # is verilated once as a hierarchical block of its own and shared by all
  # its copies.
  cp dv/tb/brm_hier.vlt "$build/hier.vlt"
  awk '/^module / {name = $2; sub(/\(.*/, "", name); start = NR}
       /^endmodule/ && name != "" {if (NR - start > 20000) print name; name = ""}' "$netlist_top" \
    | sed 's/.*/hier_block -module "&"/' >> "$build/hier.vlt"
  verilate="verilator --cc --exe --timing --assert -Irtl -Idv/checkers --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-MULTIDRIVEN -O2 \
    --hierarchical $build/hier.vlt --output-split 20000 --output-split-cfuncs 2000 \
    -f $build/files.f $libraries dv/tb/brm_main.cpp -CFLAGS -DBRM_MODEL=V$top"
  compile="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
else
  # Only the unit and the modules below it are read. The merged chip netlist
  # holds connection lines of more than 40,000 preprocessor tokens, which
  # Verilator refuses, and the rest of it would only slow the build.
  python3 syn/extract_netlist.py "$netlist" "brm_$bench" "$build/netlist.v" > "$build/extract.log" 2>&1 \
    || { echo "FAIL gate $bench: $(tail -1 "$build/extract.log")"; exit 1; }
  sed -n 's/^extract_netlist: [^,]*, /netlist: /p' "$build/extract.log" > "$build/figures.txt"

  # Netlist modules below the unit take a gate_ prefix, so that they cannot
  # meet the RTL modules of the same name
  sed -i -E "s/^module brm_/module gate_brm_/; s/^([[:space:]]+)brm_([A-Za-z0-9_]+ )/\1gate_brm_\2/; \
    s/^module gate_brm_$bench\b/module brm_$bench/" "$build/netlist.v"

  # As for the regionizer, every module below the unit that flattens to more
  # than 20,000 lines is verilated alone into a library, and the unit build
  # reads the rest of the netlist and the library wrappers. Verilator did not
  # get through the flat object lane (about 680,000 cells) in two hours.
  python3 dv/gate/split_netlist.py "$build/netlist.v" "brm_$bench" "$build/split" \
    > "$build/split.log" || { echo "FAIL gate $bench: netlist split"; exit 1; }
  netlist_files=$build/split/brm_$bench.v
  while read -r block; do
    netlist_files="$netlist_files $build/lib/$block/$block.sv"
    libraries="$libraries $build_path/lib/$block/lib$block.a"
  done < "$build/split/blocks.txt"
  verilate="verilator --cc --exe --main --timing -Irtl +define+BRM_GATE --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-MULTIDRIVEN \
    --output-split 20000 --output-split-cfuncs 2000 \
    $build/cells.v $netlist_files dv/models/fakeram7_64x256.v $rtl_sources $sources $libraries"
  compile="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
fi

# Netlist libraries, GATE_JOBS at a time
build_library() {
  local block=$1
  mkdir -p "$build/lib"
  verilator --cc --lib-create "$block" --top-module "$block" --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-MULTIDRIVEN -O2 \
    --output-split 20000 --output-split-cfuncs 2000 --Mdir "$build/lib/$block" \
    "$build/cells.v" dv/models/fakeram7_64x256.v "$build/split/$block.v" > "$build/lib/$block.log" 2>&1 &&
    make -C "$build/lib/$block" -f "V$block.mk" "lib$block.a" \
      OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 >> "$build/lib/$block.log" 2>&1 ||
    { echo "library $block failed, see $build/lib/$block.log"; exit 255; }
}

build_model() {
  if [ -s "$build/split/blocks.txt" ]; then
    xargs -P "$jobs" -n 1 bash -c 'build_library "$0"' < "$build/split/blocks.txt" > "$build/build.log" 2>&1 ||
      return 1
  fi
  $verilate --top-module $top --Mdir $build -o V$top >> $build/build.log 2>&1 &&
    make -j $jobs -C $build -f V$top.mk $compile >> $build/build.log 2>&1
}
export -f build_library build_model
export build jobs verilate top compile

# The resident memory of the whole build is watched, and a build past
# GATE_MEMORY_GB is stopped, so a netlist too big for the machine fails here
# instead of pushing other jobs out.
tree_pids() {
  pstree -lp "$1" 2> /dev/null | grep -o '([0-9]*)' | tr -d '()'
}
started=$SECONDS
/usr/bin/time -v -o "$build/build_time.txt" bash -c build_model &
builder=$!
tree_peak=0
stopped=0
while kill -0 "$builder" 2> /dev/null; do
  resident=$(tree_pids "$builder" | xargs -r ps -o rss= -p 2> /dev/null | awk '{sum += $1} END {print int(sum / 1024)}')
  [ "${resident:-0}" -gt "$tree_peak" ] && tree_peak=$resident
  if [ "${resident:-0}" -gt $((memory_limit_gb * 1024)) ]; then
    stopped=1
    tree_pids "$builder" | tac | xargs -r kill 2> /dev/null
    break
  fi
  sleep 5
done
wait "$builder"
status=$?
build_seconds=$((SECONDS - started))
if [ $stopped -eq 1 ]; then
  echo "FAIL gate $bench: build stopped after $build_seconds s with $tree_peak MB resident, over $memory_limit_gb GB"
  exit 1
fi
build_peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$build/build_time.txt")
echo "build: $build_seconds s, peak $((${build_peak:-0} / 1024)) MB in one process, $tree_peak MB in all" >> "$build/figures.txt"
if [ $status -ne 0 ] || [ ! -x "$build/V$top" ]; then
  echo "FAIL gate $bench: build failed after $build_seconds s, peak $((${build_peak:-0} / 1024)) MB"
  tail -20 "$build/build.log"
  exit 1
fi

# Run: once with the plusargs given, or, for an instance bench with GATE_TESTS
# set, once per test of that list on the same build
if [ -n "${GATE_TESTS:-}" ] && [[ $bench == instance* ]]; then
  runs=(${GATE_TESTS})
else
  runs=("")
fi
failed=0
for test in "${runs[@]}"; do
  suffix=${test:+_$test}
  args=("$@")
  [ -n "$test" ] && args+=("+test=$test")
  started=$SECONDS
  /usr/bin/time -v -o "$build/run_time$suffix.txt" "$build/V$top" +verilator+rand+reset+2 +verilator+seed+1 \
    "${args[@]}" > "$build/run$suffix.log" 2>&1
  status=$?
  run_peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$build/run_time$suffix.txt")
  echo "run${test:+ $test}: $((SECONDS - started)) s, peak $((${run_peak:-0} / 1024)) MB" >> "$build/figures.txt"
  if [ $status -ne 0 ] || ! grep -q '^TEST PASSED' "$build/run$suffix.log"; then
    echo "FAIL gate $bench${test:+ $test} (exit $status)"
    tail -20 "$build/run$suffix.log"
    failed=1
  else
    echo "PASS gate $bench${test:+ $test}: $(grep '^TEST PASSED' "$build/run$suffix.log" | head -1 | cut -c13-)"
  fi
done
tr '\n' ' ' < "$build/figures.txt"; echo
exit $failed
