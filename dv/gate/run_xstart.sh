#!/usr/bin/env bash
# Reset from an all-X start in Icarus: run_xstart.sh <bench> <netlist>
set -u
cd "$(dirname "$0")/../.."
bench=${1:?usage: run_xstart.sh <bench> <netlist>}
netlist=${2:?usage: run_xstart.sh <bench> <netlist>}
build=${GATE_BUILD:-${BUILD:-build}/gate}/xstart_$bench
time_limit=${XSTART_TIMEOUT:-7200}
memory_limit_gb=${XSTART_MEMORY_GB:-10}
export TMPDIR=/tmp

if [ -z "${FLOW_HOME:-}" ]; then echo "FAIL xstart $bench: FLOW_HOME not set"; exit 1; fi
if [ ! -s "$netlist" ]; then echo "FAIL xstart $bench: no netlist $netlist"; exit 1; fi
bench_file=dv/gate/tb_xstart_$bench.sv
[ -f "$bench_file" ] || { echo "FAIL xstart: no bench $bench_file"; exit 1; }
rm -rf "$build"
mkdir -p "$build"

# The platform's own cell models, whose flops start at X in Icarus
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
# Icarus takes about 11 kB per cell. Its address space is capped, so a netlist
# too big for the machine fails here instead of pushing other jobs out of
# memory.
capped="prlimit --as=$((memory_limit_gb * 1024 * 1024 * 1024))"

started=$SECONDS
/usr/bin/time -v -o "$build/build_time.txt" timeout "$time_limit" \
  $capped iverilog -g2012 -Irtl -o "$build/xstart.vvp" -s "tb_xstart_$bench" "$bench_file" "$netlist" \
  dv/models/fakeram7_64x256.v "$cells"/*RVT*.v "$cells/empty.v" > "$build/build.log" 2>&1
status=$?
peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$build/build_time.txt")
echo "build: $((SECONDS - started)) s, peak $((${peak:-0} / 1024)) MB" > "$build/figures.txt"
if [ $status -ne 0 ]; then
  echo "FAIL xstart $bench: build failed (exit $status)"
  grep -v "sorry: ifnone" "$build/build.log" | tail -20
  exit 1
fi
# A port width that differs from the testbench's is only a warning in Icarus
if grep -q "of module .* expects .* bit(s), given" "$build/build.log"; then
  echo "FAIL xstart $bench: port widths differ from the netlist"
  grep "of module .* expects .* bit(s), given" "$build/build.log" | head -5
  exit 1
fi

started=$SECONDS
/usr/bin/time -v -o "$build/run_time.txt" timeout "$time_limit" $capped vvp -n "$build/xstart.vvp" \
  > "$build/run.log" 2>&1
status=$?
peak=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$build/run_time.txt")
echo "run: $((SECONDS - started)) s, peak $((${peak:-0} / 1024)) MB" >> "$build/figures.txt"
if [ $status -ne 0 ] || ! grep -q '^TEST PASSED xstart' "$build/run.log"; then
  echo "FAIL xstart $bench (exit $status)"
  tail -20 "$build/run.log"
  exit 1
fi
echo "PASS xstart $bench: $(grep '^TEST PASSED' "$build/run.log" | cut -c20-)"
tr '\n' ' ' < "$build/figures.txt"; echo
