#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

OUT=build/coverage
DATA=$OUT/data
RESULTS=build/tests/results.tsv

for tool in verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "error: $tool not found on PATH" >&2; exit 1; }
done

mkdir -p "$OUT"

# RTL TESTS
# make test runs every build with coverage and leaves one database per test in
# build/coverage/data. Tests with a known issue are left out, and so are the
# model and Python checks, which run no RTL, and the full-size tests, whose
# models are built without coverage.
awk -F'|' '
  /^[[:space:]]*(#|$)/ { next }
  {
    for (field = 1; field <= 3; field++) gsub(/^[[:space:]]+|[[:space:]]+$/, "", $field)
    if ($3 == "" && $2 ~ /dv\/(unit|tb)\// && $2 !~ /N=128/) print $1
  }' dv/tests.list > "$OUT/tests.txt"

if [ ! -s "$OUT/tests.txt" ]; then
  echo "error: no RTL test in dv/tests.list" >&2
  exit 1
fi

# A database counts only if its test passed in the last make test and no RTL
# file changed after it was written
status=0
databases=()
newest_rtl=$(find rtl -name '*.sv' -printf '%T@ %p\n' | sort -n | tail -n 1 | cut -d' ' -f2)
while read -r name; do
  database=$DATA/$name.dat
  result=$(awk -F'\t' -v name="$name" '$1 == name { print $2 }' "$RESULTS" 2>/dev/null || true)
  if [ ! -s "$database" ]; then
    echo "FAIL $name has no coverage database, run make test first"
    status=1
  elif [ "$result" != PASS ]; then
    echo "FAIL $name did not pass in the last make test (${result:-no result})"
    status=1
  elif [ "$newest_rtl" -nt "$database" ]; then
    echo "FAIL $name wrote its database before $newest_rtl changed, run make test again"
    status=1
  else
    databases+=("$database")
  fi
done < "$OUT/tests.txt"

if ((${#databases[@]} == 0)); then
  echo "error: no coverage database to merge" >&2
  exit 1
fi

# MERGE AND REPORT
rm -rf "$OUT/annotated"
verilator_coverage --write "$OUT/merged.dat" "${databases[@]}"
verilator_coverage --annotate "$OUT/annotated" --annotate-min 1 "$OUT/merged.dat" > /dev/null

python3 scripts/coverage_report.py "$OUT/merged.dat" \
  --waivers dv/coverage_waivers.txt --plan doc/test_plan.rst \
  --lists rtl/cfec_full.f rtl/cfec_proof.f --uncovered "$OUT/uncovered.txt" || status=1

exit $status
