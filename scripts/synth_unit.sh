#!/usr/bin/env bash
# Synthesize one RTL module as top with the settings of syn/config.mk, then time it
set -uo pipefail

usage="usage: synth_unit.sh MODULE BUILD_DIR [RTL_ROOT]"
unit=${1:?$usage}
build=${2:?$usage}
rtl_root=${3:-.}
syn_dir=$(dirname "$(realpath "$0")")/../syn
jobs=${JOBS:-1}
limit=${SYNTH_TIMEOUT:-3600}

[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
[ -d "$rtl_root/rtl" ] || { echo "synth: no rtl/ under $rtl_root"; exit 1; }

# The flow reads a copy of the RTL, which may come from a snapshot, and of our
# own syn/, so edits made while it runs do not mix versions.
work=${SYNTH_WORK:-$(realpath -m "$build")/synth_$unit}
rm -rf "$work"
mkdir -p "$work/src"
cp -r "$rtl_root/rtl" "$syn_dir" "$work/src/"

# Two variables of the flow pass through the environment, because their lists
# hold spaces: SYNTH_BLACKBOXES leaves the named modules empty, and
# SYNTH_NETLIST_FILES skips Yosys and takes those netlists instead.
unset MAKEFLAGS MAKELEVEL MFLAGS
flow=(env TMPDIR=/tmp make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$work/src/syn/config.mk" WORK_HOME="$work" NUM_CORES="$jobs"
  DESIGN_NAME="$unit" DESIGN_NICKNAME="$unit" ${FLOW_ARGS:-})
logs=$work/logs/asap7/$unit/base
reports=$work/reports/asap7/$unit/base
results=$work/results/asap7/$unit/base

# A netlist with empty modules cannot be linked, so it stops at the Yosys netlist.
target=synth
[ -n "${SYNTH_BLACKBOXES:-}" ] && target=$results/1_2_yosys.v

# Synthesis
start=$(date +%s)
timeout "$limit" "${flow[@]}" "$target" > "$work/synth.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
if [ $status -eq 124 ]; then
  echo "synth $unit: FAIL, synthesis did not finish in $limit s (last step: $(ls -t "$logs" 2>/dev/null | head -1))"
  exit 1
elif [ $status -ne 0 ]; then
  echo "synth $unit: FAIL, synthesis exited with $status after $seconds s, log in $work/synth.log"
  tail -5 "$work/synth.log"
  exit 1
fi
cpu=$(awk '/CPU time: user/ {for (i = 1; i < NF; i++) if ($i == "user") t += $(i + 1)} END {printf "%.0f", t}' \
  "$logs"/1_*.log)
if [ -n "${SYNTH_BLACKBOXES:-}" ]; then
  # The empty modules come out with their local parameters as overrides,
  # which the timer's netlist reader refuses. The unit netlists have none.
  perl -0pi -e 's/ #\(\n(?:\s*\.\w+\([^\n]*\),?\n)+\s*\) / /g' "$results/1_2_yosys.v"
  echo "synth $unit: netlist without $SYNTH_BLACKBOXES in $seconds s, not timed"
  exit 0
fi

# Timing
"${flow[@]}" run RUN_SCRIPT="$work/src/syn/timing.tcl" RUN_LOG_NAME_STEM=synth_timing > "$work/timing.log" 2>&1
slack=$(sed -n 's/^synth timing: worst setup slack at WC \([-0-9.]*\) ps$/\1/p' "$work/timing.log")
netlist=$(sed -n 's/^synth netlist: //p' "$work/timing.log")
recovery=$(sed -n 's/^synth reset: recovery at WC worst slack \([-0-9.]*\) ps, .*/\1/p' "$work/timing.log")
removal=$(sed -n 's/^synth reset: removal at BC worst slack \([-0-9.]*\) ps, .*/\1/p' "$work/timing.log")
if [ -z "$slack" ] || [ -z "$netlist" ]; then
  echo "synth $unit: FAIL, no slack or cell count in the timing report, log in $work/timing.log"
  tail -5 "$work/timing.log"
  exit 1
fi

# Summary
# Hierarchical statistics list each kept module with its submodules.
if [ -f "$reports/synth_stat.txt" ]; then
  sed -n '/=== design hierarchy ===/,/ cells$/p' "$reports/synth_stat.txt" |
    awk '$1 ~ /^[0-9]+$/ && NF == 3 && $3 ~ /^obl_/ {printf "synth modules: %s cells, %s um2, %s\n", $1, $2, $3}'
  sed -n 's/^\(Found and reported .*\)/synth check: \1/p' "$reports/synth_check.txt"
fi
sed -n '/^synth paths:/p; /^synth crossings:/p; /^synth instances:/p; /^synth families:/p; /^synth timing: [0-9]* endpoints/p; /^synth reset:/p' "$work/timing.log"
# Processor time is also given, because the wall clock depends on the load.
gated=
grep -q "^synth reset: removal not gated" "$work/timing.log" && gated=" (not gated)"
echo "synth $unit: $netlist, worst slack $slack ps at 2.5 ns WC, reset recovery ${recovery:-none} ps at WC," \
  "removal ${removal:-none} ps at BC$gated, synthesis $seconds s ($cpu s CPU)"
if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
  echo "synth $unit: FAILED, negative setup slack"
  exit 1
fi

# The timing script decides on the reset recovery and says so in its last
# line. A run that stopped before it fails.
if ! grep -q "^synth timing: reset recovery passed$" "$work/timing.log"; then
  echo "synth $unit: FAILED, reset recovery not timed or negative"
  exit 1
fi
