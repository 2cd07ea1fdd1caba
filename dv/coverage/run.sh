#!/usr/bin/env bash
# Coverage report over the runs of make test: run.sh report NAME...
set -u
cd "$(dirname "$0")/../.."
build=${BUILD:-build}
cov=$build/coverage
exclusions=dv/coverage/exclusions.txt
target=90
# Files that must reach the target on their own as well as in the total.
# brm_top.v has no flop of its own since each instance registers its reset
# copies, so it counts as structural.
own_target="rtl/brm_instance.v"
rm -rf "$cov"
mkdir -p "$cov"

report() {
  local status=0 name data=()

  # Every run must have passed and left its data. A unit test writes it into
  # its own build folder and a top-level test next to its log.
  local file builds=()
  for name in "$@"; do
    if [[ -d dv/unit/$name ]]; then
      file=$build/$name/coverage.dat; builds+=("$build/$name")
    else
      file=$build/top_$name.dat
    fi
    if [[ $(cat "$build/results/$name" 2>/dev/null) != pass ]]; then
      echo "FAIL coverage: $name did not run to a pass"; status=1
    elif ! head -1 "$file" 2>/dev/null | grep -q '^# SystemC::Coverage'; then
      echo "FAIL coverage: $name left no coverage data"; status=1
    elif tail -n +2 "$file" | grep -qvaE "^C '.*' [0-9]+\$"; then
      echo "FAIL coverage: unparsed line in the data of $name"; status=1
    else
      data+=("$file")
    fi
  done
  [[ -d $build/tb ]] && builds+=("$build/tb")
  if [[ ${#data[@]} -eq 0 ]]; then echo "FAIL coverage: no data"; return 1; fi

  # Merge by source position. The hierarchy field is dropped first, so that a
  # module counts once however many testbenches and instances reach it.
  rm -rf "$cov/flat"; mkdir -p "$cov/flat"
  local index=0
  for file in "${data[@]}"; do
    index=$((index + 1))
    sed "s/\x01h\x02[^\x01']*//" "$file" > "$cov/flat/$index.dat"
  done
  verilator_coverage --write "$cov/merged.dat" "$cov"/flat/*.dat || { echo "FAIL coverage: merge"; return 1; }

  # Source files read by the coverage builds
  find "${builds[@]}" -name '*__verFiles.dat' -exec awk '$1 == "S" {gsub(/"/, "", $NF); print $NF}' {} + \
    | sed "s|^$PWD/||" | sort -u > "$cov/sources.txt"

  # A file without points counts as structural only if it has no procedural
  # block, because Verilator puts no point on instances or plain assignments.
  ls rtl/*.v > "$cov/rtl_files.txt"
  grep -o '``c_[a-z0-9_]*``' doc/testplan.rst | tr -d '`' | sort -u > "$cov/planned.txt"
  [[ -s $cov/planned.txt ]] || { echo "FAIL coverage: no cover points in doc/testplan.rst"; status=1; }
  grep -lE '^[[:space:]]*(always|initial|function|task)\b' rtl/*.v > "$cov/procedural.txt"
  awk -v excl="$exclusions" -v target="$target" -v kept="$cov/rtl.dat" \
      -v rtl_list="$cov/rtl_files.txt" -v sources="$cov/sources.txt" \
      -v procedural_list="$cov/procedural.txt" -v own_target="$own_target" -v planned_list="$cov/planned.txt" '
    # Keep the RTL points, drop the excluded ones, and count per file
    function fail(msg) { failures = failures "FAIL coverage: " msg "\n"; bad = 1 }
    function pct(hit, all) { return all ? sprintf("%5.1f %%", 100 * hit / all) : "    -  " }
    function cover_before(a, b,    fa, fb, la, lb) {
      fa = cover_place[a]; sub(/:[0-9]+$/, "", fa); la = substr(cover_place[a], length(fa) + 2) + 0
      fb = cover_place[b]; sub(/:[0-9]+$/, "", fb); lb = substr(cover_place[b], length(fb) + 2) + 0
      return fa < fb || (fa == fb && la < lb)
    }
    BEGIN {
      SUBSEP = "\t"
      while ((getline row < excl) > 0) {
        lineno++
        if (row ~ /^[ \t]*(#|$)/) continue
        if (split(row, part, /[ \t]+/) < 3 || part[2] !~ /^[0-9]+(-[0-9]+)?$/) {
          fail("unparsed exclusion at line " lineno ": " row); continue
        }
        n_excl++
        excl_file[n_excl] = part[1]
        split(part[2], span, "-")
        excl_first[n_excl] = span[1]
        excl_last[n_excl] = (2 in span) ? span[2] : span[1]
        excl_text[n_excl] = row
        delete span
      }
      while ((getline row < rtl_list) > 0) rtl[row] = 1
      while ((getline row < sources) > 0) read_in[row] = 1
      while ((getline row < procedural_list) > 0) procedural[row] = 1
      while ((getline row < planned_list) > 0) planned[row] = 1
      split(own_target, own_list, " ")
      for (i in own_list) own[own_list[i]] = 1
      print "# SystemC::Coverage-3" > kept
    }
    NR == 1 && /^# SystemC::Coverage/ { next }
    {
      if (!match($0, /^C \047.*\047 [0-9]+$/)) { fail("unparsed data line " NR); next }
      count = $NF
      key = substr($0, 4, length($0) - length(count) - 5)
      file = ""; line = ""; type = ""; name = ""
      n = split(key, field, "\001")
      for (i = 2; i <= n; i++) {
        split(field[i], kv, "\002")
        if (kv[1] == "f") file = kv[2]
        else if (kv[1] == "l") line = kv[2]
        else if (kv[1] == "t") type = kv[2]
        else if (kv[1] == "o") name = kv[2]
      }
      if (file == "" || line !~ /^[0-9]+$/ || type == "") { fail("unparsed point at line " NR); next }
      # A cover point counts once over every parameter set of its checker
      if (type == "user") {
        point = name " " file ":" line
        if (!(point in cover_index)) {
          cover_index[point] = ++user_all
          cover_name[user_all] = name
          cover_place[user_all] = file ":" line
        }
        cover_count[cover_index[point]] += count
      }
      if (!(file in rtl)) next
      for (e = 1; e <= n_excl; e++) {
        if (file == excl_file[e] && line >= excl_first[e] && line <= excl_last[e]) {
          used[e]++; excluded++; next
        }
      }
      print > kept
      if (type != "line" && type != "branch") next
      all[file, type]++
      if (count > 0) hit[file, type]++
    }
    END {
      for (e = 1; e <= n_excl; e++) if (!used[e]) fail("exclusion matches no point: " excl_text[e])
      for (i = 1; i <= user_all; i++) {
        if (cover_count[i] > 0) { user_hit++; name_hit[cover_name[i]] = 1 }
        else fail("cover point " cover_name[i] " never hit at " cover_place[i])
        name_built[cover_name[i]] = 1
      }
      for (name in planned) {
        if (!(name in name_built)) fail("cover point " name " of the test plan is in no coverage build")
        else if (!(name in name_hit)) fail("cover point " name " of the test plan is never hit")
      }
      printf "%-28s %14s %9s %14s %9s\n", "RTL file", "lines", "", "branches", ""
      n_files = 0
      for (file in rtl) names[++n_files] = file
      for (i = 2; i <= n_files; i++) {
        v = names[i]
        for (j = i - 1; j >= 1 && names[j] > v; j--) names[j + 1] = names[j]
        names[j + 1] = v
      }
      for (i = 1; i <= n_files; i++) {
        file = names[i]
        lh = hit[file, "line"] + 0; la = all[file, "line"] + 0
        bh = hit[file, "branch"] + 0; ba = all[file, "branch"] + 0
        note = ""
        if (la + ba == 0) {
          if (!(file in read_in)) {
            note = "not in any coverage build"; fail(file " is not in any coverage build")
          } else if (file in procedural) {
            note = "not reached"; fail(file " has procedural code but no point was reached")
          } else {
            note = "no points (structural)"
          }
        } else if ((la && lh < la * target / 100) || (ba && bh < ba * target / 100)) {
          note = "under " target " %"
          if (file in own) fail(file " is under " target " %")
        }
        if (file in own && la + ba == 0) fail(file " has no points")
        printf "%-28s %6d/%-6d %s %6d/%-6d %s  %s\n", file, lh, la, pct(lh, la), bh, ba, pct(bh, ba), note
        line_hit += lh; line_all += la; branch_hit += bh; branch_all += ba
      }
      printf "%-28s %6d/%-6d %s %6d/%-6d %s\n", "total", line_hit, line_all, pct(line_hit, line_all),
        branch_hit, branch_all, pct(branch_hit, branch_all)
      printf "excluded points: %d, cover points: %d of %d hit\n", excluded, user_hit, user_all

      # Cover points in source order
      printf "\n%-30s %-40s %10s\n", "cover point", "source", "hits"
      for (i = 1; i <= user_all; i++) order[i] = i
      for (i = 2; i <= user_all; i++) {
        v = order[i]
        for (j = i - 1; j >= 1 && cover_before(v, order[j]); j--) order[j + 1] = order[j]
        order[j + 1] = v
      }
      for (i = 1; i <= user_all; i++) {
        k = order[i]
        printf "%-30s %-40s %10d\n", cover_name[k], cover_place[k], cover_count[k]
      }
      printf "\n"
      if (line_hit < line_all * target / 100) fail(sprintf("line coverage under %d %%", target))
      if (branch_hit < branch_all * target / 100) fail(sprintf("branch coverage under %d %%", target))
      if (line_all == 0 || branch_all == 0) fail("no RTL points")
      if (user_all == 0) fail("no cover points in the coverage builds")
      printf "%d %d %d %d\n", line_hit, line_all, branch_hit, branch_all > (kept ".sum")
      printf "%s", failures
      exit bad
    }
  ' "$cov/merged.dat" || status=1

  # Cross-check the totals with the tool, and annotate the RTL for reading misses
  rm -rf "$cov/annotated"
  if ! verilator_coverage --annotate "$cov/annotated" --annotate-min 1 --annotate-points "$cov/rtl.dat" \
    > "$cov/annotate.log" 2>&1; then
    echo "FAIL coverage: annotation"; status=1
  else
    local lh la bh ba
    read -r lh la bh ba < "$cov/rtl.dat.sum"
    tr -d ' ' < "$cov/annotate.log" | grep -q "^line:.*($lh/$la)" \
      && tr -d ' ' < "$cov/annotate.log" | grep -q "^branch:.*($bh/$ba)" \
      || { echo "FAIL coverage: totals differ from verilator_coverage"; cat "$cov/annotate.log"; status=1; }
    echo "Missed points are marked with % in $cov/annotated"
  fi

  if [[ $status -eq 0 ]]; then echo "PASS coverage: at least $target % of RTL lines and branches, every cover point hit"; fi
  return $status
}

mode=${1:?usage: run.sh report NAME...}
shift
case $mode in
  report) report "$@" ;;
  *) echo "usage: run.sh report NAME..."; exit 2 ;;
esac
