#!/usr/bin/env bash
# Synthesize and time one top of one build: run_synth.sh <build> <top>
set -euo pipefail

build=${1:?build (full, reduced)}
top=${2:?top module}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/syn/${build}_${top}

for tool in yosys sta make; do
  command -v "$tool" >/dev/null || { echo "error: $tool not found on PATH" >&2; exit 1; }
done
test -x /usr/bin/time || { echo "error: /usr/bin/time not found" >&2; exit 1; }
test -f "$flow_home/Makefile" || { echo "error: no flow in FLOW_HOME=$flow_home" >&2; exit 1; }

mkdir -p "$work"
cd "$work"
rm -f summary.txt
flow=(make --no-print-directory -f "$flow_home/Makefile" FLOW_HOME="$flow_home"
  DESIGN_CONFIG="$root/syn/config.mk" SYN_BUILD="$build" SYN_TOP="$top")
variant=asap7/${build}_${top}/base

# SYNTHESIS
# Earlier results are removed so that time and memory always cover a whole run.
"${flow[@]}" clean_synth >/dev/null
/usr/bin/time -v -o time.txt "${flow[@]}" synth 2>&1 | tee synth.log

grep -q "[0-9]" results/$variant/clock_period.txt \
  || { echo "error: the flow found no clock period in the SDC" >&2; exit 1; }

# TIMING AND NAMED PATHS
# OpenSTA reads the Liberty files, the netlist and the SDC without an OpenROAD
# database and reports both. Each corner has a run of its own to keep the peak
# memory of the full-size top down. The settings come from the flow.
rm -f reports/$variant/syn_*
settings=$("${flow[@]}" print-RESULTS_DIR print-REPORTS_DIR print-NUM_CORES print-CORNERS \
  print-WC_LIB_FILES print-BC_LIB_FILES)
while IFS= read -r line; do
  export "${line%%: *}=${line#*: }"
done <<<"$settings"
export DESIGN_NAME=$top
corners=($CORNERS)

for corner in "${corners[@]}"; do
  status=0
  CORNERS=$corner /usr/bin/time -v -o timing_time_$corner.txt \
    sta -exit -no_init -no_splash -threads "$NUM_CORES" "$root/syn/time_synth.tcl" \
    2>&1 | tee timing_$corner.log || status=$?
  if [ "$status" -ne 0 ]; then
    echo "error: the timing step at $corner exited with status $status" >&2
    exit 1
  fi
  for report in timing_summary paths_summary; do
    mv reports/$variant/syn_$report.txt reports/$variant/syn_${report}_$corner.txt
  done
done

# SUMMARY
stat=reports/$variant/synth_stat.txt
timing=()
paths=()
for corner in "${corners[@]}"; do
  timing+=(reports/$variant/syn_timing_summary_$corner.txt)
  paths+=(reports/$variant/syn_paths_summary_$corner.txt)
done
for report in "$stat" "${timing[@]}" "${paths[@]}" reports/$variant/syn_timing_WC.rpt reports/$variant/syn_timing_BC.rpt; do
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
  cat "${timing[@]}" | sed 's/^/  /'
  echo
  echo "Named paths, from registers unless a port is named"
  cat "${paths[@]}" | sed 's/^/  /'
} >summary.txt

cat summary.txt
