#!/usr/bin/env bash
# Pass or fail a layout run from the flow's final reports
set -uo pipefail

usage="usage: pnr_check.sh DESIGN REPORTS_DIR LOGS_DIR RESULTS_DIR"
design=${1:?$usage}
reports=${2:?$usage}
logs=${3:?$usage}
results=${4:?$usage}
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

# Port delays
# Every port but the clock needs a minimum and a maximum delay, or hold or
# setup on its paths is not timed at all. The ports are those of the final
# netlist and the delays those of the final SDC, which names each port bit.
sdc=$results/6_final.sdc
netlist=$results/6_final.v
if [ ! -s "$sdc" ]; then
  fail "no final SDC $sdc"
elif [ ! -s "$netlist" ]; then
  fail "no final netlist $netlist"
else
  ports=
  while read -r kind message; do
    if [ "$kind" = ports ]; then
      ports=$message
    else
      fail "$message"
    fi
  done < <(awk '
    function ports_of(line, start) {
      start = index(line, "[get_ports ")
      if (start == 0) return ""
      line = substr(line, start + 11)
      if (substr(line, 1, 1) == "{") return substr(line, 2, index(line, "}") - 2)
      return substr(line, 1, index(line, "]") - 1)
    }

    function check(kind, port, absent) {
      if (port in clock) return
      total++
      absent = ""
      if (!((kind, port, "minimum") in delay)) absent = "minimum"
      if (!((kind, port, "maximum") in delay)) absent = absent (absent == "" ? "" : " and ") "maximum"
      if (absent == "") return
      missing++
      if (missing <= 5) print "fail " kind " " port " has no " absent " delay"
    }

    FNR == NR && $1 == "create_clock" {
      count = split(ports_of($0), names, " ")
      for (i = 1; i <= count; i++) clock[names[i]] = 1
      next
    }

    FNR == NR && ($1 == "set_input_delay" || $1 == "set_output_delay") {
      count = split(ports_of($0), names, " ")
      if (count == 0 || $2 !~ /^-?[0-9]+(\.[0-9]+)?$/ || $0 ~ / -(rise|fall)( |$)/) {
        print "fail port delay not understood in " FILENAME ": " $0
        next
      }
      kind = $1 == "set_input_delay" ? "input" : "output"
      minimum = $0 ~ / -min( |$)/ || $0 !~ / -max( |$)/
      maximum = $0 ~ / -max( |$)/ || $0 !~ / -min( |$)/
      for (i = 1; i <= count; i++) {
        if (minimum) delay[kind, names[i], "minimum"] = 1
        if (maximum) delay[kind, names[i], "maximum"] = 1
      }
      next
    }

    FNR == NR { next }

    $1 == "wire" || $1 == "endmodule" { exit }

    $1 == "input" || $1 == "output" || $1 == "inout" {
      line = $0
      sub(/;.*/, "", line)
      count = split(line, words, " ")
      if ($1 == "inout" || count < 2 || count > 3 || (count == 3 && words[2] !~ /^\[[0-9]+:[0-9]+\]$/)) {
        print "fail port declaration not understood in " FILENAME ": " $0
        next
      }
      if (count == 2) {
        check($1, words[2])
        next
      }
      split(substr(words[2], 2, length(words[2]) - 2), range, ":")
      low = range[1] + 0 < range[2] + 0 ? range[1] + 0 : range[2] + 0
      high = range[1] + 0 < range[2] + 0 ? range[2] + 0 : range[1] + 0
      for (bit = low; bit <= high; bit++) check($1, words[3] "[" bit "]")
    }

    END { print "ports " total + 0 " " missing + 0 }
  ' "$sdc" "$netlist")
  read -r total missing <<< "${ports:-0 0}"
  if [ "$total" -eq 0 ]; then
    fail "no ports found in $netlist"
  else
    echo "pnr check: $((total - missing)) of $total ports with minimum and maximum delays"
    [ "$missing" -eq 0 ] || fail "$missing of $total ports lack a minimum or maximum delay"
  fi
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
