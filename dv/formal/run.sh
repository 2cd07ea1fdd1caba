#!/usr/bin/env bash
# Run and judge every task of one proof: run.sh NAME
set -u
cd "$(dirname "$0")/../.."
name=${1:?usage: run.sh NAME}
sby_file=dv/formal/$name.sby
work=${BUILD:-build}/formal
[[ $work == /* ]] || work=$PWD/$work
mkdir -p "$work"
[[ -s $sby_file ]] || { echo "FAIL formal $name: no $sby_file"; exit 1; }
command -v sby > /dev/null || { echo "FAIL formal $name: sby not found"; exit 1; }

tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF && !/^#/ {print $1}' "$sby_file")
[[ -n $tasks ]] || { echo "FAIL formal $name: no [tasks] section"; exit 1; }

failed=0
for task in $tasks; do
  dir=$work/${name}_$task
  rm -rf "$dir"
  start=$SECONDS
  (cd dv/formal && timeout "${FORMAL_TIMEOUT:-900}" sby -f -d "$dir" "$name.sby" "$task") > "$work/${name}_$task.log" 2>&1
  status=$(awk '{print $1; exit}' "$dir/status" 2>/dev/null)
  mode=$(grep -m1 -E '^mode ' "$dir/config.sby" 2>/dev/null | awk '{print $2}')
  depth=$(grep -m1 -E '^depth ' "$dir/config.sby" 2>/dev/null | awk '{print $2}')
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$dir/config.sby" 2>/dev/null)
  case $mode in
    prove) scope="unbounded" ;;
    bmc)   scope="bounded, depth ${depth:-20}" ;;
    *)     scope="mode ${mode:-unknown}" ;;
  esac

  # Only PASS in prove or bmc mode counts, and a missing status or a crash fails
  if [[ $status == PASS && ( $mode == prove || $mode == bmc ) ]]; then
    echo "PASS formal $name $task ($engine, $scope, $((SECONDS - start)) s)"
  else
    echo "FAIL formal $name $task (status ${status:-none}, $scope)"
    tail -20 "$dir/logfile.txt" 2>/dev/null || tail -20 "$work/${name}_$task.log"
    failed=1
  fi
done
exit $failed
