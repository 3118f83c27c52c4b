#!/usr/bin/env bash
# Pass or fail a layout run from the flow's final reports
set -uo pipefail

usage="usage: pnr_check.sh DESIGN REPORTS_DIR LOGS_DIR"
design=${1:?$usage}
reports=${2:?$usage}
logs=${3:?$usage}
status=0
declare -A slack=()
cells=-
util=-
drc=-

fail() {
  echo "pnr check: FAIL, $*"
  status=1
}

# Cells after synthesis
# A hierarchical netlist lists the whole design last in its hierarchy section.
stat=$reports/synth_stat.txt
if [ -s "$stat" ]; then
  cells=$(sed -n '/=== design hierarchy ===/,$p' "$stat" | awk '$NF == "cells" {n = $1} END {print n}')
  [ -n "$cells" ] || cells=$(awk '$NF == "cells" {print $1; exit}' "$stat")
fi
if [[ $cells =~ ^[0-9]+$ ]]; then
  echo "pnr check: $cells cells after synthesis"
else
  cells=-
  fail "no cell count in $stat"
fi

# Utilization of the finished layout
report_json=$logs/6_report.json
util=$(sed -n 's/.*"finish__design__instance__utilization": *\([0-9.]*\).*/\1/p' "$report_json" 2>/dev/null | head -1)
if [[ $util =~ ^[0-9.]+$ ]]; then
  util=$(awk -v u="$util" 'BEGIN {printf "%.1f", 100 * u}')
  echo "pnr check: $util% utilization"
else
  util=-
  fail "no utilization in $report_json"
fi

# Slack per corner and routed nets
corners=$reports/6_corners.rpt
if [ ! -s "$corners" ]; then
  fail "no per-corner report $corners"
else
  # A last line without a newline is read too, so a cut-short report cannot hide it.
  while read -r line || [ -n "$line" ]; do
    if [[ $line =~ ^corner\ (WC|BC)\ (setup|hold)\ worst\ slack\ (-?[0-9]+\.[0-9])\ ps\ at\ [^\ ]+$ ]]; then
      echo "pnr check: ${BASH_REMATCH[1]} ${BASH_REMATCH[2]} worst slack ${BASH_REMATCH[3]} ps"
      slack[${BASH_REMATCH[1]}_${BASH_REMATCH[2]}]=${BASH_REMATCH[3]}
      # The sign decides, because a slack just below zero is printed as -0.0.
      [[ ${BASH_REMATCH[3]} != -* ]] || fail "negative ${BASH_REMATCH[2]} slack at ${BASH_REMATCH[1]}"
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
last=$(grep 'Number of violations' "$route_log" 2>/dev/null | tail -1)
if [ -z "$last" ]; then
  fail "no violation count in $route_log"
elif [[ ! $last =~ Number\ of\ violations\ =\ ([0-9]+)\.?$ ]]; then
  fail "violation count not understood in $route_log: $last"
else
  count=${BASH_REMATCH[1]}
  drc=$count
  drc_list=$reports/5_route_drc.rpt
  if [ -f "$drc_list" ]; then
    listed=$(grep -c '^violation type' "$drc_list")
    echo "pnr check: $count router DRC violations ($listed listed)"
    [ "$listed" -eq "$count" ] || fail "$listed violations listed in 5_route_drc.rpt against $count in the log"
  else
    echo "pnr check: $count router DRC violations"
    fail "no violation list $drc_list"
  fi
  [ "$count" -eq 0 ] || fail "$count router DRC violations"
fi

# One line for the table of make pnr-table
result=PASS
[ $status -eq 0 ] || result=FAIL
echo "pnr summary: $design $cells $util ${slack[WC_setup]:--} ${slack[WC_hold]:--}" \
  "${slack[BC_setup]:--} ${slack[BC_hold]:--} $drc $result"
if [ $status -eq 0 ]; then
  echo "pnr check: PASS"
fi
exit $status
