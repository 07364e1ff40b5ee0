#!/usr/bin/env bash
# Synthesize and time one top of one build: run_synth.sh <build> <top>
set -euo pipefail

build=${1:?build (full, reduced)}
top=${2:?top module}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/syn/${build}_${top}

for tool in yosys openroad make; do
  command -v "$tool" >/dev/null || { echo "error: $tool not found on PATH" >&2; exit 1; }
done
test -x /usr/bin/time || { echo "error: /usr/bin/time not found" >&2; exit 1; }
test -f "$flow_home/Makefile" || { echo "error: no flow in FLOW_HOME=$flow_home" >&2; exit 1; }

mkdir -p "$work"
cd "$work"
flow=(make --no-print-directory -f "$flow_home/Makefile" FLOW_HOME="$flow_home"
  DESIGN_CONFIG="$root/syn/config.mk" SYN_BUILD="$build" SYN_TOP="$top")
variant=asap7/${build}_${top}/base

# SYNTHESIS
# Earlier results are removed so that time and memory always cover a whole run.
"${flow[@]}" clean_synth >/dev/null
/usr/bin/time -v -o time.txt "${flow[@]}" synth 2>&1 | tee synth.log

grep -q "[0-9]" results/$variant/clock_period.txt \
  || { echo "error: the flow found no clock period in the SDC" >&2; exit 1; }

# TIMING
status=0
"${flow[@]}" run RUN_SCRIPT="$root/syn/report_timing.tcl" RUN_LOG_NAME_STEM=1_3_timing \
  2>&1 | tee timing.log || status=$?
if [ "$status" -ne 0 ]; then
  echo "error: the timing step exited with status $status" >&2
  exit 1
fi

# NAMED PATHS
"${flow[@]}" run RUN_SCRIPT="$root/syn/report_paths.tcl" RUN_LOG_NAME_STEM=1_4_paths \
  2>&1 | tee paths.log || status=$?
if [ "$status" -ne 0 ]; then
  echo "error: the path report exited with status $status" >&2
  exit 1
fi

# SUMMARY
stat=reports/$variant/synth_stat.txt
timing=reports/$variant/syn_timing_summary.txt
paths=reports/$variant/syn_paths_summary.txt
for report in "$stat" "$timing" "$paths" reports/$variant/syn_timing_WC.rpt reports/$variant/syn_timing_BC.rpt; do
  test -s "$report" || { echo "error: $report is missing" >&2; exit 1; }
done

{
  echo "make synth SYN_BUILD=$build SYN_TOP=$top"
  echo
  echo "Run"
  grep -E "Elapsed \(wall clock\)|Maximum resident set size" time.txt | sed 's/^\s*/  /'
  echo
  echo "Cells per module, submodules included (mean over instances)"
  printf "  %-28s %9s %11s %11s\n" module instances "cells each" cells
  awk -f "$root/syn/module_cells.awk" "$stat" | sort -k4,4nr
  echo
  echo "Memory macros"
  # A module shared by several instances holds its macros once in the netlist,
  # so they are counted from the totals of the whole design.
  if grep -q "^=== design hierarchy ===" "$stat"; then
    totals=$(sed -n '/^=== design hierarchy ===/,$p' "$stat")
  else
    totals=$(cat "$stat")
  fi
  echo "$totals" | awk '$3 ~ /^(fakeram7|fakeregfile)_[0-9x]+$/ { printf "  %6d %s\n", $1, $3; found = 1 }
    END { if (!found) print "  none" }'
  echo
  echo "Timing after synthesis, no placement, ideal clock"
  sed 's/^/  /' "$timing"
  echo
  echo "Named paths, from registers unless a port is named"
  sed 's/^/  /' "$paths"
} >summary.txt

cat summary.txt
