#!/usr/bin/env bash
# Runs every task of every proof here in parallel. Anything but PASS fails.
set -u
out=$1
limit=${FORMAL_TIMEOUT:-600}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

# Tasks of each proof, from its [tasks] section
jobs=()
for file in "$here"/*.sby; do
  proof=$(basename "$file" .sby)
  for task in $(awk '/^\[/ { inside = ($0 == "[tasks]"); next } inside && NF { print $1 }' "$file"); do
    jobs+=("$proof:$task")
  done
done

for job in "${jobs[@]}"; do
  proof=${job%%:*}
  task=${job#*:}
  (
    cd "$here" || exit 1
    start=$SECONDS
    timeout "$limit" sby -f -d "$out/${proof}_$task" "$proof.sby" "$task" >"$out/${proof}_$task.log" 2>&1
    echo "$? $((SECONDS - start))" >"$out/${proof}_$task.rc"
  ) &
done
wait

failed=0
for job in "${jobs[@]}"; do
  proof=${job%%:*}
  task=${job#*:}
  dir="$out/${proof}_$task"
  read -r rc seconds <"$out/${proof}_$task.rc"
  status=$(awk '{ print $1; exit }' "$dir/status" 2>/dev/null)
  [ $rc -eq 124 ] && status="TIMEOUT"
  mode=$(awk '$1 == "mode" { print $2 }' "$dir/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" { print $2 }' "$dir/config.sby" 2>/dev/null)
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$dir/config.sby" 2>/dev/null)

  # A bounded result states its depth; an induction proof the depth it closed at
  case "$mode:$engine" in
    prove:smtbmc*) scope="unbounded, k-induction at depth ${depth:-20}" ;;
    prove:abc\ pdr*) scope="unbounded, PDR" ;;
    bmc:*) scope="bounded to depth ${depth:-20}" ;;
    cover:*) scope="cover to depth ${depth:-20}" ;;
    *) scope="$mode by $engine" ;;
  esac
  if [ "$status" = "PASS" ] && [ "$rc" -eq 0 ]; then
    echo "PASS $proof $task ($scope, ${seconds} s)"
  else
    echo "FAIL $proof $task: ${status:-no status} ($scope, ${seconds} s, log $out/${proof}_$task.log)"
    tail -15 "$out/${proof}_$task.log"
    failed=1
  fi
done
exit $failed
