#!/usr/bin/env bash
# Build and run every unit test and top-level test; known failures do not fail the run
set -u
cd "$(dirname "$0")/.."
mkdir -p build
jobs=$(nproc)
results=build/results.txt
: > "$results"

known() { grep -q "^$1 " dv/known_failures.txt 2>/dev/null; }

record() {
  local name=$1 rc=$2
  if [[ $rc -eq 0 ]]; then echo "pass $name" >> "$results"
  elif known "$name"; then echo "known $name" >> "$results"
  else echo "fail $name" >> "$results"; fi
}

# Unit tests, built in parallel
units=$(ls dv/unit)
make -s -j"$jobs" -k $(for u in $units; do echo "build/$u/Vtb_$u"; done) > build/unit_build.log 2>&1
for u in $units; do
  make -s "test-$u"
  record "$u" $?
done

# Top-level tests: one line per test, name then the runner and its arguments.
# The first instance test builds the testbench and the others reuse it.
while read -r name runner args; do
  [[ -z $name || $name == \#* ]] && continue
  bash "$runner" $args > "build/top_$name.log" 2>&1
  rc=$?
  [[ $runner == dv/tb/run_tb.sh ]] && export TB_NOBUILD=1
  if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "build/top_$name.log"; then
    echo "PASS $(grep '^TEST PASSED' "build/top_$name.log" | head -1 | cut -c13-)"; rc=0
  else
    echo "FAIL $name (exit $rc)"; tail -15 "build/top_$name.log"; rc=1
  fi
  record "$name" $rc
done < <(grep -v '^#' dv/top_tests.txt)

passed=$(grep -c '^pass' "$results")
failed=$(grep -c '^fail' "$results")
known_count=$(grep -c '^known' "$results")
if [[ $known_count -gt 0 ]]; then
  echo "Known failures (listed in dv/known_failures.txt): $(grep '^known' "$results" | cut -d' ' -f2 | tr '\n' ' ')"
fi
echo "test: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
