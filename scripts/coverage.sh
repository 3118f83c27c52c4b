#!/usr/bin/env bash
# Line, branch and cover point figures of the coverage data left by the test runs
set -euo pipefail
cd "$(dirname "$0")/.."

results=${1:-build/results}
out=${2:-build/coverage}
exclusions=dv/coverage/exclusions.txt
waivers=dv/coverage/cover_waivers.txt
target=90
mkdir -p "$out"; rm -f "$out"/*

# Every run must have left its data file
runs=$(find "$results" -name '*.result' | sort)
[ -n "$runs" ] || { echo "coverage: no runs in $results"; exit 1; }
missing=0
for run in $runs; do
  [ -s "${run%.result}.dat" ] || { echo "coverage: no data from ${run#"$results"/} ($(cat "$run"))"; missing=1; }
done
[ "$missing" -eq 0 ] || exit 1

# Merge, then lcov form for lines and branches
verilator_coverage --write "$out/merged.dat" $(sed 's/\.result$/.dat/' <<< "$runs")
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat"

# RTL lines and branches after exclusions, checkers left out
files=$(sed -e 's|//.*||' rtl/obl_rtl.f | grep -v '_pkg\.sv' | xargs)
status=0
awk -v target=$target -v files="$files" -f - "$exclusions" "$out/merged.info" <<'AWK' || status=1
FNR == NR {
  if ($0 ~ /^[[:space:]]*(#|$)/) next
  if (NF < 3) { print "coverage: exclusion without a reason: " $0; bad = 1; next }
  if ($2 == "-") none[$1] = 1; else excluded[$1 ":" $2] = 1
  next
}
/^SF:/ { file = substr($0, 4); keep = file ~ /^rtl\/obl_.*\.sv$/ && file !~ /_chk\.sv$/; if (keep) seen[file] = 1; next }
!keep { next }
/^(DA|BRDA):/ {
  split(substr($0, index($0, ":") + 1), field, ",")
  key = file ":" field[1]
  if (key in excluded) { used[key] = 1; next }
  count = /^DA/ ? field[2] : field[4]
  kind = /^DA/ ? "line" : "branch"
  total[file, kind]++; total["", kind]++
  if (count > 0) { hit[file, kind]++; hit["", kind]++ }
}
function pct(file, kind) { return total[file, kind] ? 100 * hit[file, kind] / total[file, kind] : 100 }
END {
  n = split(files, list, " ")
  for (i = 1; i <= n; i++) if (!(list[i] in seen) && !(list[i] in none)) { print "coverage: no data for " list[i]; bad = 1 }
  for (file in none) if (file in seen) { print "coverage: " file " has coverage points but is listed without any"; bad = 1 }
  for (key in excluded) if (!(key in used)) { print "coverage: excluded line has no coverage point: " key; bad = 1 }
  printf "%-32s %17s %17s\n", "file", "lines", "branches"
  for (i = 1; i <= n; i++) if (list[i] in seen)
    printf "%-32s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%\n", list[i], hit[list[i], "line"], total[list[i], "line"], pct(list[i], "line"), hit[list[i], "branch"], total[list[i], "branch"], pct(list[i], "branch")
  printf "%-32s %6d/%-5d %5.1f%% %6d/%-5d %5.1f%%\n", "total", hit["", "line"], total["", "line"], pct("", "line"), hit["", "branch"], total["", "branch"], pct("", "branch")
  if (pct("", "line") < target || pct("", "branch") < target) { printf "coverage: lines or branches under %d%%\n", target; bad = 1 }
  exit bad
}
AWK

# Cover points: hit, or waived with a reason
awk -F"'" '/\001t\002(user|covergroup)\001/ && /\001f\002dv\/coverage\// {
  delete value; n = split($2, part, "\001")
  for (i = 2; i <= n; i++) { split(part[i], kv, "\002"); value[kv[1]] = kv[2] }
  name = value["t"] == "user" ? value["o"] : value["h"]
  count[name] += $3
} END { for (name in count) print name, count[name] }' "$out/merged.dat" | sort > "$out/points.txt"
[ -s "$out/points.txt" ] || { echo "coverage: no cover points in the data"; exit 1; }
[ -f "$waivers" ] || { echo "coverage: $waivers is missing"; exit 1; }

# A waiver of a point that is hit or not in the data is stale and fails.
awk -v waivers="$waivers" '
FILENAME == waivers {
  if ($0 ~ /^[[:space:]]*(#|$)/) next
  if (NF < 2) { print "coverage: cover waiver without a reason: " $0; bad = 1; next }
  if ($1 in waived) { print "coverage: cover point waived twice: " $1; bad = 1 }
  waived[$1] = 1
  next
}
{
  seen[$1] = 1
  if ($2 > 0 && ($1 in waived)) { print "cover " $1 ": " $2 ", but waived in " waivers; bad = 1 }
  else if ($2 > 0) print "cover " $1 ": " $2
  else if ($1 in waived) print "cover " $1 ": not hit, waived in " waivers
  else { print "cover " $1 ": not hit"; bad = 1 }
}
END {
  for (name in waived) if (!(name in seen)) { print "coverage: waived cover point not in the data: " name; bad = 1 }
  exit bad
}' "$waivers" "$out/points.txt" || status=1
echo "cover points: $(awk '$2 > 0' "$out/points.txt" | wc -l) of $(wc -l < "$out/points.txt") hit"
exit $status
