#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."

for tool in sby yosys bitwuzla yosys-abc; do
  if ! command -v "$tool" >/dev/null; then
    echo "error: $tool is not on PATH" >&2
    exit 1
  fi
done

# PROOF TASKS
# Each line is a run name, its sby file and its sby task (empty when the file
# has none). The store invariant runs one task per store. Every run gets its
# own folder and its own time limit however long it waits for a core, because
# runs that share a prefix share a status database. A run that fails, errors
# or runs out of time leaves a status other than PASS.
runs=(
  "store0 formal/store_invariant.sby store0"
  "store1 formal/store_invariant.sby store1"
  "store2 formal/store_invariant.sby store2"
  "store3 formal/store_invariant.sby store3"
  "store4 formal/store_invariant.sby store4"
  "store5 formal/store_invariant.sby store5"
  "store6 formal/store_invariant.sby store6"
  "store7 formal/store_invariant.sby store7"
  "sched_latency formal/sched_latency.sby"
  "output_order formal/output_order.sby"
  "flip_order formal/flip_order.sby"
)

rm -rf build/formal
mkdir -p build/formal
printf '%s\n' "${runs[@]}" | xargs -P "${FORMAL_JOBS:-$(nproc)}" -L 1 \
  sh -c 'mkdir -p "build/formal/$1" && start=$(date +%s) \
    && sby -f --prefix "build/formal/$1/run" "$2" ${3:-} > "build/formal/$1.log" 2>&1; \
    echo $(($(date +%s) - start)) > "build/formal/$1.seconds"' sh
sby_status=$?

failed=0
for run in "${runs[@]}"; do
  read -r name file task <<<"$run"
  folder="build/formal/$name/run${task:+_$task}"
  result=$(head -n 1 "$folder/status" 2>/dev/null || echo "no status")
  seconds=$(cat "build/formal/$name.seconds" 2>/dev/null || echo "?")
  echo "$name: $result (${seconds} s)"
  [[ $result == PASS* ]] || failed=1
done

if ((sby_status != 0 || failed)); then
  echo "error: a proof did not pass, see build/formal/*.log" >&2
  exit 1
fi
echo "all proofs passed"
