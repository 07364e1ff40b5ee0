#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."

LIMIT=${FORMAL_TIMEOUT:-600}

for tool in sby yosys bitwuzla yosys-abc timeout nproc; do
  if ! command -v "$tool" >/dev/null; then
    echo "error: $tool is not on PATH" >&2
    exit 1
  fi
done

# ONE RUN
# sby -j 1 keeps a run on one core, so the base case and the induction step of
# a prove task take turns. The time limit counts from the start of the run, not
# from the start of make formal, and the sby file limits are longer.
if [[ ${1:-} == --one ]]; then
  name=$2
  file=$3
  task=${4:-}
  mkdir -p "build/formal/$name"
  start=$SECONDS
  timeout -k 30 "$LIMIT" sby -f -j 1 --prefix "build/formal/$name/run" "$file" $task \
    >"build/formal/$name.log" 2>&1
  echo $? >"build/formal/$name.exit"
  echo $((SECONDS - start)) >"build/formal/$name.seconds"
  exit 0
fi

# PROOF TASKS
# Each line is a run name, its sby file and its sby task (empty when the file
# has none). The store invariant runs one task per store. Every run gets its
# own folder, because runs that share a prefix share a status database.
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

# No more runs than cores, whatever FORMAL_JOBS asks for
cores=$(nproc)
jobs=${FORMAL_JOBS:-$cores}
((jobs > cores)) && jobs=$cores

rm -rf build/formal
mkdir -p build/formal
export LIMIT
printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -L 1 bash scripts/formal.sh --one

# SUMMARY
# A run passes only with a PASS status. A time-out, an undecided property
# (UNKNOWN), an error or a missing status fails.
failed=0
for run in "${runs[@]}"; do
  read -r name file task <<<"$run"
  folder="build/formal/$name/run${task:+_$task}"
  seconds=$(cat "build/formal/$name.seconds" 2>/dev/null || echo "?")
  case $(cat "build/formal/$name.exit" 2>/dev/null) in
    124 | 137) result="TIMEOUT after $LIMIT s" ;;
    *) result=$(head -n 1 "$folder/status" 2>/dev/null || echo "no status") ;;
  esac
  echo "$name: $result (${seconds} s)"
  [[ $result == PASS* ]] || failed=1
done

if ((failed)); then
  echo "error: a proof did not pass, see build/formal/*.log" >&2
  exit 1
fi
echo "all proofs passed on $jobs cores, each within $LIMIT s"
