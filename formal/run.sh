#!/usr/bin/env bash
# Runs every SymbiYosys proof in this folder and prints one line per task
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=$(mkdir -p "${1:-build/formal}" && cd "${1:-build/formal}" && pwd)
limit=${FORMAL_TIMEOUT:-900}
jobs=${FORMAL_JOBS:-2}

setting() {
  sed -n "s/^$2: $3 //p" "$1" | head -1
}

run_task() {
  local file=$1 task=$2
  local name mode depth engine reach start rc took status result
  name=$(basename "$file" .sby)
  mode=$(setting "$file" "$task" mode)
  depth=$(setting "$file" "$task" depth)
  engine=$(sed -n "s/^$task: //p" <(sed -n '/^\[engines\]/,/^\[/p' "$file") | head -1)
  case $mode in
    prove) reach="unbounded (k-induction, k=$depth)" ;;
    bmc) reach="bounded, depth $depth" ;;
    *) reach="$mode, depth $depth" ;;
  esac

  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f -d "$out/${name}_$task" "$file" "$task") \
    > "$out/${name}_$task.log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))
  status=$(cat "$out/${name}_$task/status" 2>/dev/null | awk '{print $1}')

  # Only a clean PASS counts. A time-out, an error or an undecided
  # induction (UNKNOWN) fails the target.
  if [ $rc -eq 124 ]; then
    result="FAIL (time-out after $limit s)"
  elif [ $rc -eq 0 ] && [ "$status" = PASS ]; then
    result=PASS
  else
    result="FAIL (${status:-no status}, sby exit $rc)"
  fi
  printf '%-24s %-6s %-18s %-34s %-8s %5d s\n' "$name" "$task" "$engine" "$reach" "$result" \
    "$took" > "$out/${name}_$task.result"
}

# Tasks run FORMAL_JOBS at a time, and their lines are printed in file order.
tasks=()
for file in "$here"/*.sby; do
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' "$file"); do
    name=$(basename "$file" .sby)
    rm -f "$out/${name}_$task.result"
    tasks+=("$out/${name}_$task.result")
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    run_task "$file" "$task" &
  done
done
wait

failed=0
for result in "${tasks[@]}"; do
  if [ -s "$result" ]; then
    cat "$result"
    grep -q ' PASS ' "$result" || failed=$((failed + 1))
  else
    echo "$(basename "$result" .result): FAIL (no result)"
    failed=$((failed + 1))
  fi
done

[ $failed -eq 0 ] || { echo "formal: $failed task(s) did not pass, logs in $out"; exit 1; }
echo "formal: every task passed"
