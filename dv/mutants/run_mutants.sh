#!/usr/bin/env bash
# Apply each fault of mutants.tsv to a copy of the tree and run its unit test
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"
if [[ ! -s $table ]]; then echo "FAIL mutants: no table"; exit 1; fi

run_one() {
  local id=$1 test_name=$2 file=$3 line=$4 old=$5 new=$6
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
  if ! make -s -C "$dir" BUILD=build "build/$test_name/Vtb_$test_name" > "$dir/build.log" 2>&1; then
    echo "nobuild $id"; return
  fi
  if make -s -C "$dir" BUILD=build "test-$test_name" > "$dir/run.log" 2>&1; then
    echo "survived $id"
  else
    echo "killed $id"
  fi
}
export -f run_one
export work

tail -n +2 "$table" | while IFS=$'\t' read -r id test_name file line class old new; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$test_name" "$file" "$line" "$old" "$new"
done | xargs -0 -n 6 -P "$(nproc)" bash -c 'run_one "$@"' _ > "$work/outcome.txt"

total=$(wc -l < "$work/outcome.txt")
killed=$(grep -c '^killed' "$work/outcome.txt")
survived=$(grep '^survived' "$work/outcome.txt" | cut -d' ' -f2 | sort -n | tr '\n' ' ')
unwaived=""
for id in $survived; do
  grep -q "^$id " dv/mutants/waivers.txt 2>/dev/null || unwaived="$unwaived $id"
done
echo "mutants: $killed of $total killed; not built: $(grep -c '^nobuild' "$work/outcome.txt"); line gone: $(grep -c '^gone' "$work/outcome.txt"); survived: ${survived:-none}"
if [[ -n $unwaived ]]; then echo "FAIL mutants: unwaived survivors$unwaived"; exit 1; fi
echo "PASS mutants"
