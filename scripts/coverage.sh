#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

JOBS=${TEST_JOBS:-2}
TIMEOUT=${COVERAGE_TIMEOUT:-1800}
OUT=build/coverage
DATA=$OUT/data
LOGS=$OUT/logs

for tool in verilator verilator_coverage python3 timeout flock; do
  command -v "$tool" >/dev/null || { echo "error: $tool not found on PATH" >&2; exit 1; }
done

rm -rf "$DATA" "$LOGS" "$OUT/annotated"
mkdir -p "$DATA" "$LOGS"

# RTL TESTS
# Tests with a known issue are left out, and so are the model and Python
# checks, which run no RTL. The full-size top-level tests are left out too,
# because their coverage build takes well over an hour. The same source lines
# run in the reduced top and in the full-size unit tests.
awk -F'|' '
  /^[[:space:]]*(#|$)/ { next }
  {
    for (field = 1; field <= 3; field++) gsub(/^[[:space:]]+|[[:space:]]+$/, "", $field)
    if ($2 ~ /dv\/tb\/top\.mk/ && $2 ~ /N=128/) next
    if ($3 == "" && $2 ~ /dv\/(unit|tb)\//) print $1 "\t" $2
  }' dv/tests.list > "$OUT/tests.txt"

if [ ! -s "$OUT/tests.txt" ]; then
  echo "error: no RTL test in dv/tests.list" >&2
  exit 1
fi

run_one() {
  local name=$1 command=$2
  if timeout "$TIMEOUT" bash -c "$command COVERAGE=1 COVERAGE_FILE=$DATA/$name.dat" \
      >"$LOGS/$name.log" 2>&1 < /dev/null; then
    echo "PASS $name"
  else
    echo "FAIL $name, log $LOGS/$name.log"
    touch "$LOGS/$name.failed"
  fi
}
while IFS=$'\t' read -r name command; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n || true; done
  run_one "$name" "$command" &
done < "$OUT/tests.txt"
wait

status=0
while IFS=$'\t' read -r name _; do
  if [ -e "$LOGS/$name.failed" ]; then
    status=1
  elif [ ! -s "$DATA/$name.dat" ]; then
    echo "FAIL $name wrote no coverage database"
    status=1
  fi
done < "$OUT/tests.txt"

# MERGE AND REPORT
verilator_coverage --write "$OUT/merged.dat" "$DATA"/*.dat
verilator_coverage --annotate "$OUT/annotated" --annotate-min 1 "$OUT/merged.dat" > /dev/null

python3 scripts/coverage_report.py "$OUT/merged.dat" \
  --waivers dv/coverage_waivers.txt --plan doc/test_plan.rst \
  --lists rtl/cfec_full.f rtl/cfec_proof.f --uncovered "$OUT/uncovered.txt" || status=1

exit $status
