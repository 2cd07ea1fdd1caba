#!/usr/bin/env bash
# Run one unit or top-level test and record its result, or judge the results
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
results=$build/results
mkdir -p "$results"

record() {
  local name=$1 rc=$2
  if [[ $rc -eq 0 ]]; then echo pass > "$results/$name"; else echo fail > "$results/$name"; fi
}

mode=${1:?usage: run_all.sh unit NAME | top NAME | summary NAME...}
shift
case $mode in
  unit)
    name=$1
    rm -f "$results/$name" "$build/$name/coverage.dat"
    bash dv/run_test.sh "$name" "$build/$name/Vtb_$name" "$build/$name/run.log"
    record "$name" $?
    ;;

  top)
    # One line per test in dv/top_tests.txt: name, then the runner and its arguments
    name=$1
    rm -f "$results/$name"
    read -r _ runner args < <(grep -E "^$name[[:space:]]" dv/top_tests.txt)
    if [[ -z ${runner:-} ]]; then echo "FAIL $name (not in dv/top_tests.txt)"; record "$name" 1; exit 0; fi
    log=$build/top_$name.log
    rm -f "$build/top_$name.dat"
    TB_NOBUILD=1 TB_COVERAGE=$build/top_$name.dat bash "$runner" $args > "$log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log"; then
      echo "PASS $name: $(grep '^TEST PASSED' "$log" | head -1 | cut -c13-)"
    else
      echo "FAIL $name (exit $rc)"; tail -15 "$log"; rc=1
    fi
    record "$name" $rc
    ;;

  summary)
    # A test with no result did not run, and counts as failed
    passed=0; failed=0; known_list=""
    for name in "$@"; do
      result=$(cat "$results/$name" 2>/dev/null || echo "not run")
      if [[ $result == pass ]]; then
        passed=$((passed + 1))
      elif grep -q "^$name " dv/known_failures.txt 2>/dev/null; then
        known_list="$known_list $name"
      else
        [[ $result == "not run" ]] && echo "FAIL $name (not run)"
        failed=$((failed + 1))
      fi
    done
    if [[ -n $known_list ]]; then
      echo "Known failures (listed in dv/known_failures.txt):$known_list"
    fi
    echo "test: $passed passed, $failed failed"
    [[ $failed -eq 0 ]]
    ;;

  *)
    echo "usage: run_all.sh unit NAME | top NAME | summary NAME..."; exit 2 ;;
esac
