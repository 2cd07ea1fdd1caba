#!/usr/bin/env bash
# Prove a mutant equivalent to the original module with eqy
# usage: equiv.sh ID
set -u
cd "$(dirname "$0")/../.."
id=${1:?usage: equiv.sh ID}
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants/equiv-$id
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [[ -z $row ]]; then echo "FAIL equiv $id: no such row"; exit 1; fi
IFS=$'\t' read -r _ _ file line _ old new <<< "$row"
module=$(basename "$file" .v)
command -v eqy > /dev/null || { echo "FAIL equiv $id: eqy is not installed"; exit 1; }
rm -rf "$work"; mkdir -p "$work"
if [[ "$(sed -n "${line}p" "$file")" != "$old" ]]; then echo "FAIL equiv $id: line changed"; exit 1; fi
python3 - "$file" "$line" "$new" "$work/mutant.v" <<'PY'
import sys
path, line, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
lines[line - 1] = new
open(out, 'w').write('\n'.join(lines))
PY

# Both sides are flattened, with submodules read from rtl/. Every matched net
# is a cut point, and the bits of one net are proved together, because eqy's
# default of one partition per driving cell is far too slow on the sorter and
# the particle-flow builder.
write_config() {
  local name=$1 hide=$2 side source
  {
    for side in gold gate; do
      source=$file
      [[ $side == gate ]] && source=$work/mutant.v
      printf '[%s]\n' "$side"
      printf 'read_verilog -Irtl %s\n' "$source"
      printf 'hierarchy -check -libdir rtl -top %s\n' "$module"
      printf 'prep -top %s\nflatten\n%s\n\n' "$module" "$hide"
    done
    printf '[collect *]\njoin *\n\n'
    printf '# smtbmc runs a base case and a k-induction step, both 4 cycles deep.\n'
    printf '# Only a closed induction step passes, so a pass holds for every cycle.\n'
    printf '[strategy induction]\nuse sby\nengine smtbmc yices\ndepth 4\n'
  } > "$work/$name.eqy"
}

# We use the sby strategy rather than eqy's sat strategy. The sat strategy asks
# for defined $anyinit cells and an undefined start state at once, so its base
# case holds vacuously on any partition with a gate register.

# An error, a time-out or an undecided induction leaves no PASS file
prove() {
  write_config "$1" "$2"
  timeout 1800 eqy -f -d "$work/$1" "$work/$1.eqy" > "$work/eqy-$1.log" 2>&1 &&
    [[ -e $work/$1/PASS ]]
}

# Wires of the same name are matched first. A mutant that changes an internal
# wire for values that never reach the ports fails that match, so it gets a
# second proof with only the ports matched.
if prove named ""; then echo "PASS equiv $id ($module)"
elif prove ports "rename -hide w:* x:* %d"; then echo "PASS equiv $id ($module, at the ports)"
else echo "FAIL equiv $id ($module)"; tail -5 "$work/eqy-ports.log"; exit 1; fi
