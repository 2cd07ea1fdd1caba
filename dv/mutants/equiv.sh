#!/usr/bin/env bash
# Prove a mutant equivalent to the original module with Yosys equivalence passes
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
rm -rf "$work"; mkdir -p "$work"
if [[ "$(sed -n "${line}p" "$file")" != "$old" ]]; then echo "FAIL equiv $id: line changed"; exit 1; fi
python3 - "$file" "$line" "$new" "$work/mutant.v" <<'PY'
import sys
path, line, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
lines[line - 1] = new
open(out, 'w').write('\n'.join(lines))
PY

# Wires of the same name are matched first. A mutant that changes an internal
# wire for values that never reach the ports fails that match, so it gets a
# second proof with only the ports matched.
prove() {
  yosys -q -l "$work/yosys-$1.log" -p "
    read_verilog -Irtl $file; rename $module gold
    read_verilog -Irtl $work/mutant.v; rename $module gate
    proc; flatten; opt_clean
    $2
    equiv_make gold gate equiv; hierarchy -top equiv
    equiv_simple -seq 4; equiv_induct -seq 4
    equiv_status -assert" > /dev/null 2>&1
}
if prove named ""; then echo "PASS equiv $id ($module)"
elif prove ports "rename -hide w:* x:* %d"; then echo "PASS equiv $id ($module, at the ports)"
else echo "FAIL equiv $id ($module)"; tail -5 "$work/yosys-ports.log"; exit 1; fi
