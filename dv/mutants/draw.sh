#!/usr/bin/env bash
# Draw one-line RTL faults with shuf and append them to mutants.tsv
# usage: draw.sh TEST CONTROL_COUNT DATA_COUNT FILE...
set -eu
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
test_name=$1; want_control=$2; want_data=$3; shift 3

# Operators as old@new, tried in this order on each drawn line
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  " 1'b1@ 1'b0"
  " 1'b0@ 1'b1"
  ' + @ - '
  ' - @ + '
  ' & @ | '
  ' | @ & '
  ' > @ >= '
  ' >= @ > '
  ' < @ > '
  '(!@('
)
control_re='state|valid|start|count|cnt|credit|ptr|pop|push|full|empty|done|last|flag|err|win|lock|ack|req|busy|sel|if \(|case'

next_id=$(( $( (grep -v '^id' "$table" 2>/dev/null || true) | cut -f1 | sort -n | tail -1) + 1 ))
[[ -s $table ]] || printf 'id\ttest\tfile\tline\tclass\told\tnew\n' > "$table"

have_control=0; have_data=0
# A declaration is a candidate only when it assigns an expression. A line that
# already has a row is not drawn again, because the operator list would give it
# the same fault.
candidates=$(for f in "$@"; do
  grep -n '' "$f" | grep -vE '^[0-9]+:\s*(//|`|input|output|module|localparam|parameter|genvar|for )' \
    | grep -vE '^[0-9]+:\s*(wire|reg )[^=]*$' | sed "s|^|$f:|"
done | awk -v table="$table" '
  BEGIN { while ((getline row < table) > 0) { split(row, field, "\t"); taken[field[3] ":" field[4]] = 1 } }
  { split($0, place, ":"); if (!((place[1] ":" place[2]) in taken)) print }' | shuf)

while IFS= read -r entry; do
  [[ $have_control -ge $want_control && $have_data -ge $want_data ]] && break
  file=${entry%%:*}; rest=${entry#*:}; line=${rest%%:*}; text=${rest#*:}
  if grep -qE "$control_re" <<< "$text"; then class=control; else class=data; fi
  [[ $class == control && $have_control -ge $want_control ]] && continue
  [[ $class == data && $have_data -ge $want_data ]] && continue
  for op in "${operators[@]}"; do
    old=${op%%@*}; new=${op#*@}
    [[ $text == *"$old"* ]] || continue
    # Skip nonblocking assignments for the comparison operators
    if [[ $old == ' < ' || $old == ' > ' ]] && [[ $text == *"<="* && $text != *"if"* ]]; then continue; fi
    mutated=${text/"$old"/"$new"}
    [[ $mutated != "$text" ]] || continue
    printf '%d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$test_name" "$file" "$line" "$class" "$text" "$mutated" >> "$table"
    next_id=$((next_id + 1))
    if [[ $class == control ]]; then have_control=$((have_control + 1)); else have_data=$((have_data + 1)); fi
    break
  done
done <<< "$candidates"
echo "drew $have_control control and $have_data data faults for $test_name"
