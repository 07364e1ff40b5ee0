#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."

for tool in sby yosys bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "error: $tool is not on PATH" >&2
    exit 1
  fi
done

# STORE INVARIANT
# One task per store and one sby run per task, so that each task has its own
# time limit however long it waits for a core. Each run gets its own folder,
# because runs that share a prefix share a status database. A task that fails,
# errors or runs out of time leaves a status other than PASS.
tasks=(store0 store1 store2 store3 store4 store5 store6 store7)
rm -rf build/formal
mkdir -p build/formal
printf '%s\n' "${tasks[@]}" | xargs -P "${FORMAL_JOBS:-$(nproc)}" -I '{}' \
  sh -c 'mkdir -p "build/formal/$1" && sby -f --prefix "build/formal/$1/store_invariant" \
    formal/store_invariant.sby "$1" > "build/formal/$1.log" 2>&1' sh '{}'
sby_status=$?

failed=0
for task in "${tasks[@]}"; do
  result=$(head -n 1 "build/formal/$task/store_invariant_$task/status" 2>/dev/null || echo "no status")
  echo "store_invariant $task: $result"
  [[ $result == PASS* ]] || failed=1
done

if ((sby_status != 0 || failed)); then
  echo "error: store invariant not proved, see build/formal/store*.log" >&2
  exit 1
fi
echo "store invariant proved by induction for all eight stores"
