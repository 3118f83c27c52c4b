#!/usr/bin/env bash
# Runs every row of the mutant table against its test, each on its own copy of the tree
set -uo pipefail
cd "$(dirname "$0")/.."

export table=dv/mutants/mutants.tsv
export work=$(realpath -m "${BUILD_DIR:-build}")/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
max_waived=2

# Copy of the tree with one line replaced. The line is looked up by its text
# when edits above it have moved it.
prepare() {
  local dir=$1 file=${2:-} line=${3:-} old=${4:-} new=${5:-} found
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r Makefile rtl dv sw "$dir"/
  [ -n "$file" ] || return 0
  if [ "$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//')" != "$old" ]; then
    found=$(awk -v old="$old" '{ text = $0; sub(/^[ \t]+/, "", text) } text == old { print FNR }' "$dir/$file")
    [ "$(wc -w <<< "$found")" -eq 1 ] || return 1
    line=$found
  fi
  NEW="$new" perl -i -pe 'if ($. == '"$line"') { /^(\s*)/; $_ = $1 . $ENV{NEW} . "\n" }' "$dir/$file"
  echo "$line"
}

# Result line that make leaves for one run: PASS or FAIL with a reason
run_test() {
  local dir=$1 run=$2 suite test seed
  suite=${run%%/*}; test=${run#*/}; seed=${test##*:}; test=${test%:*}
  make -s -C "$dir" BUILD_DIR="$dir/build" JOBS=1 run-one RUN="$run" > "$dir/run.log" 2>&1
  cat "$dir/build/results/$suite/$test.$seed.result" 2>/dev/null || echo "FAIL did not run"
}

mutant() {
  local id unit kind file line old new test waiver result
  IFS=$'\t' read -r id unit kind file line old new test waiver < <(awk -F'\t' -v id="$1" '$1 == id' "$table")
  if ! line=$(prepare "$work/$id" "$file" "$line" "$old" "$new"); then
    result="line gone"
  else
    result=$(run_test "$work/$id" "$test")
    case "$result" in
      PASS*) result="survived" ;;
      "FAIL build failed"*) result="does not build" ;;
      "FAIL wall-clock time-out"*) result="wall-clock time-out, not a kill" ;;
      "FAIL crash"*) result="crash, not a kill" ;;
      "FAIL did not run") result="did not run" ;;
      FAIL*) result="killed: ${result#FAIL }" ;;
    esac
  fi
  printf '%s\t%s\t%s:%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$test" "$result" "$waiver" > "$work/$id.row"
}

baseline() {
  local dir=$work/baseline/${1//[\/:]/-}
  prepare "$dir"
  printf '%s\t%s\n' "$1" "$(run_test "$dir" "$1")" > "$dir.row"
}

export -f prepare run_test mutant baseline

[ -f "$table" ] || { echo "mutants: $table is missing"; exit 1; }
ids=$(awk -F'\t' '!/^#/ && NF {print $1}' "$table")
[ -n "$ids" ] || { echo "mutants: no rows in $table"; exit 1; }
rm -rf "$work"; mkdir -p "$work/baseline"

# A test that fails on the unmutated tree kills nothing.
tests=$(awk -F'\t' '!/^#/ && NF {print $8}' "$table" | sort -u)
xargs -P "$jobs" -I{} bash -c 'baseline "$1"' _ {} <<< "$tests"
broken=$(cat "$work"/baseline/*.row | awk -F'\t' '$2 !~ /^PASS/ {print $1}')
xargs -P "$jobs" -I{} bash -c 'mutant "$1"' _ {} <<< "$ids"

failed=0
printf '%-4s %-13s %-44s %-30s %s\n' id unit site test result
while IFS=$'\t' read -r id unit site test result waiver; do
  if grep -qxF "$test" <<< "$broken"; then result="not run, $test fails on the unmutated tree"; fi
  case "$result" in
    killed*) ;;
    survived) if [ -n "$waiver" ]; then result="survived, waived: $waiver"; else failed=$((failed + 1)); fi ;;
    *) failed=$((failed + 1)) ;;
  esac
  printf '%-4s %-13s %-44s %-30s %s\n' "$id" "$unit" "$site" "$test" "$result"
done < <(cat "$work"/*.row | sort -n)

rows=$(wc -w <<< "$ids")
killed=$(cat "$work"/*.row | grep -c $'\tkilled')
waived=$(awk -F'\t' '!/^#/ && NF && $9 != ""' "$table" | wc -l)
echo "mutants: $killed of $rows killed, $waived waived"
[ "$waived" -le $max_waived ] || { echo "mutants: more than $max_waived waived rows"; failed=$((failed + 1)); }
[ "$failed" -eq 0 ]
