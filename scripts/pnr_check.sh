#!/usr/bin/env bash
# Pass or fail a layout run from the flow's final reports
set -uo pipefail

usage="usage: pnr_check.sh REPORTS_DIR LOGS_DIR"
reports=${1:?$usage}
logs=${2:?$usage}
status=0

fail() {
  echo "pnr check: FAIL, $*"
  status=1
}

# Slack per corner and routed nets
corners=$reports/6_corners.rpt
if [ ! -s "$corners" ]; then
  fail "no per-corner report $corners"
else
  while read -r line; do
    if [[ $line =~ ^corner\ (WC|BC)\ (setup|hold)\ worst\ slack\ (-?[0-9]+\.[0-9])\ ps\ at\ [^\ ]+$ ]]; then
      echo "pnr check: ${BASH_REMATCH[1]} ${BASH_REMATCH[2]} worst slack ${BASH_REMATCH[3]} ps"
      awk -v slack="${BASH_REMATCH[3]}" 'BEGIN {exit !(slack < 0)}' && fail "negative ${BASH_REMATCH[2]} slack at ${BASH_REMATCH[1]}"
    elif [[ $line =~ ^nets\ with\ two\ or\ more\ pins\ ([0-9]+),\ unrouted\ ([0-9]+)$ ]]; then
      echo "pnr check: ${BASH_REMATCH[1]} nets, ${BASH_REMATCH[2]} unrouted"
      [ "${BASH_REMATCH[1]}" -gt 0 ] || fail "no nets counted"
      [ "${BASH_REMATCH[2]}" -eq 0 ] || fail "${BASH_REMATCH[2]} nets unrouted"
    else
      fail "line not understood in $corners: $line"
    fi
  done < "$corners"
  for section in "WC setup" "WC hold" "BC setup" "BC hold" "nets with"; do
    grep -q "^\(corner \)\?$section" "$corners" || fail "no '$section' line in $corners"
  done
fi

# Router DRC
# The router logs its violation count after every iteration, and the last one
# stands. The violations themselves are listed in 5_route_drc.rpt.
route_log=$logs/5_2_route.log
count=$(sed -n 's/.*Number of violations = \([0-9]*\)\.\?$/\1/p' "$route_log" 2>/dev/null | tail -1)
if [ -z "$count" ]; then
  fail "no violation count in $route_log"
else
  listed=$(grep -c '^violation type' "$reports/5_route_drc.rpt" 2>/dev/null)
  echo "pnr check: $count router DRC violations (${listed:-0} listed)"
  [ "$count" -eq 0 ] || fail "$count router DRC violations"
  [ "${listed:-0}" -eq "$count" ] || fail "$listed violations listed in 5_route_drc.rpt against $count in the log"
fi

if [ $status -eq 0 ]; then
  echo "pnr check: PASS"
fi
exit $status
