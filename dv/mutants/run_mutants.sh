#!/usr/bin/env bash
# Apply one fault of mutants.tsv to a copy of the tree and run its unit test,
# or judge the outcomes: run_mutants.sh one ID | summary ID...
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants
mkdir -p "$work"
if [[ ! -s $table ]]; then echo "FAIL mutants: no table"; exit 1; fi

run_one() {
  local id=$1 row test_name file line old new
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [[ -z $row ]]; then echo "FAIL mutant $id: no such row"; return 1; fi
  IFS=$'\t' read -r _ test_name file line _ old new <<< "$row"
  local dir=$work/m$id
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl dv Makefile "$dir"/
  local current
  current=$(sed -n "${line}p" "$dir/$file")
  if [[ "$current" != "$old" ]]; then echo "gone $id"; return; fi
  python3 - "$dir/$file" "$line" "$new" <<'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split('\n')
lines[line - 1] = new
open(path, 'w').write('\n'.join(lines))
PY

  # Under make the nested build takes its compile jobs from the same jobserver.
  # Mutants are built without coverage, which verilates about three times
  # faster, and the mutants of one unit share their compiles through ccache.
  local bin=build/$test_name/Vtb_$test_name runner="" args=""
  read -r _ runner args < <(grep -E "^$test_name[[:space:]]" dv/top_tests.txt)
  if [[ -n $runner ]]; then
    bin=build/tb/instance/Vtb_instance
    [[ $runner == dv/tb/run_chip.sh ]] && bin=build/tb/chip/obj/Vtb_chip
  fi
  make -C "$dir" BUILD=build COVERAGE=0 MUTANT=1 "$bin" > "$dir/build.log" 2>&1
  if [[ ! -x $dir/$bin ]]; then echo "nobuild $id"; return; fi

  # A top-level test runs through its own runner and arguments. A unit test
  # runs with +stop_on_error and ends at its first failed check, because a
  # killed mutant needs no more.
  local status
  if [[ -n $runner ]]; then
    (cd "$dir" && TB_NOBUILD=1 bash "$runner" $args) > "$dir/run.log" 2>&1 && grep -q '^TEST PASSED' "$dir/run.log"
  else
    (cd "$dir" && bash dv/run_test.sh "$test_name" "$bin" "build/$test_name/run.log" +stop_on_error) > "$dir/run.log" 2>&1
  fi
  status=$?
  if [[ $status -eq 0 ]]; then echo "survived $id"; else echo "killed $id"; fi

  # Keep the logs and drop the objects
  find "$dir/build" -type f ! -name '*.log' -delete
}

mode=${1:?usage: run_mutants.sh one ID | summary ID...}
shift
case $mode in
  one)
    id=$1
    rm -f "$work/outcome-$id"
    outcome=$(run_one "$id")
    echo "$outcome" > "$work/outcome-$id"
    echo "mutant $outcome"
    ;;

  summary)
    # A mutant with no outcome did not run, and fails the step
    : > "$work/outcome.txt"
    missing=""
    for id in "$@"; do
      if [[ -s $work/outcome-$id ]]; then cat "$work/outcome-$id" >> "$work/outcome.txt"
      else missing="$missing $id"; fi
    done
    total=$(wc -l < "$work/outcome.txt")
    killed=$(grep -c '^killed' "$work/outcome.txt")
    survived=$(grep '^survived' "$work/outcome.txt" | cut -d' ' -f2 | sort -n | tr '\n' ' ')
    unwaived=""
    # A survivor passes only when it is waived or its equivalence proof ran and held
    for id in $survived; do
      if grep -q "^$id " dv/mutants/waivers.txt 2>/dev/null; then continue; fi
      if grep -q "^$id " dv/mutants/equivalent.txt 2>/dev/null && grep -q "^proved $id$" "$work/proof-$id" 2>/dev/null; then continue; fi
      unwaived="$unwaived $id"
    done
    echo "mutants: $killed of $total killed; not built: $(grep -c '^nobuild' "$work/outcome.txt"); line gone: $(grep -c '^gone' "$work/outcome.txt"); survived: ${survived:-none}"
    if [[ -n $missing ]]; then echo "FAIL mutants: no outcome for$missing"; exit 1; fi
    if grep -q '^FAIL' "$work/outcome.txt"; then echo "FAIL mutants: bad rows"; exit 1; fi

    # A row whose line has changed or whose copy does not build tests nothing
    gone=$(grep '^gone' "$work/outcome.txt" | cut -d' ' -f2 | sort -n | tr '\n' ' ')
    nobuild=$(grep '^nobuild' "$work/outcome.txt" | cut -d' ' -f2 | sort -n | tr '\n' ' ')
    if [[ -n $gone ]]; then echo "FAIL mutants: line gone for $gone"; exit 1; fi
    if [[ -n $nobuild ]]; then echo "FAIL mutants: not built for $nobuild"; exit 1; fi
    if [[ -n $unwaived ]]; then echo "FAIL mutants: unwaived survivors$unwaived"; exit 1; fi
    echo "PASS mutants"
    ;;

  *)
    echo "usage: run_mutants.sh one ID | summary ID..."; exit 2 ;;
esac
