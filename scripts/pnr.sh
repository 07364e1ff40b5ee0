#!/usr/bin/env bash
# Lay out blocks of the reduced build: pnr.sh [top ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
build=reduced

# BLOCKS
# The reduced top is far past 40,000 cells, so it is laid out unit by unit.
# Each unit that repeats is laid out once.
# PNR_THREADS caps the threads of each layout when several share the machine.
tops=("$@")
if ((${#tops[@]} == 0)); then
  read -r -a tops <<<"${PNR_TOPS:?no block given}"
fi

for tool in yosys openroad make python3; do
  command -v "$tool" >/dev/null || { echo "error: $tool not found on PATH" >&2; exit 1; }
done
test -x /usr/bin/time || { echo "error: /usr/bin/time not found" >&2; exit 1; }
test -f "$flow_home/Makefile" || { echo "error: no flow in FLOW_HOME=$flow_home" >&2; exit 1; }

status=0
for top in "${tops[@]}"; do
  work=$root/build/pnr/$top
  mkdir -p "$work"
  cd "$work"
  flow=(make --no-print-directory -f "$flow_home/Makefile" FLOW_HOME="$flow_home"
    DESIGN_CONFIG="$root/syn/config.mk" SYN_BUILD="$build" SYN_TOP="$top"
    ${PNR_THREADS:+NUM_CORES=$PNR_THREADS})

  # FLOW
  # A failed run is reported and the next block goes on.
  echo "layout of $top in $work"
  "${flow[@]}" clean_all >/dev/null
  if ! /usr/bin/time -v -o time.txt "${flow[@]}" finish >flow.log 2>&1; then
    echo "error: the flow failed for $top, see $work/flow.log" >&2
    status=1
    continue
  fi

  # TIMING
  if ! "${flow[@]}" run TIMING_STAGE=final RUN_SCRIPT="$root/syn/report_timing.tcl" \
      RUN_LOG_NAME_STEM=6_9_timing >timing.log 2>&1; then
    echo "error: the timing step failed for $top, see $work/timing.log" >&2
    status=1
  fi
done

python3 "$root/scripts/pnr_report.py" "${tops[@]/#/$root/build/pnr/}" || status=1
exit $status
