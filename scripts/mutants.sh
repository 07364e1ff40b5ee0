#!/usr/bin/env bash
set -u -o pipefail
cd "$(dirname "$0")/.."

TABLE=mutants/table.tsv
CI_LIST=mutants/ci.list
WORK=build/mutants
JOBS=${MUTANT_JOBS:-$(nproc)}
BUILD_TIMEOUT=${MUTANT_BUILD_TIMEOUT:-2400}
TIMEOUT=${MUTANT_TIMEOUT:-900}

# Mutants run side by side, so each build compiles on one core. Every copy
# shares the compiler cache of the working tree, where make test has left
# almost every object that a one-line change does not touch.
export VERILATOR_JOBS=${VERILATOR_JOBS:-1}
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}

for tool in git tar timeout make verilator nproc; do
  command -v "$tool" >/dev/null || { echo "error: $tool not found on PATH" >&2; exit 1; }
done

# ROW FIELDS
field() {
  awk -F'\t' -v id="$1" -v column="$2" '$1 == id { print $column }' "$TABLE"
}

test_command() {
  awk -F'|' -v name="$2" '
    /^#/ { next }
    { gsub(/^ +| +$/, "", $1) }
    $1 == name { gsub(/^ +| +$/, "", $2); print $2 }' "$1/dv/tests.list"
}

# A copy holds the files of the working tree, so it matches the baseline run
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  git ls-files -z --cached --others --exclude-standard |
    tar -c --null --no-recursion -T - -f - | tar -x -C "$1"
}

# Build and run are split so that a fault which stops the build is never
# taken for a kill
run_test() {
  local tree=$1 name=$2 log=$3 command build_command
  command=$(test_command "$tree" "$name")
  if [[ -z $command ]]; then
    echo "test $name is not in dv/tests.list" >"$log"
    return 3
  fi
  # A copy builds without coverage, which compiles several times faster
  if [[ $tree != . ]]; then
    command="$command COVERAGE=0"
  fi
  build_command=$(sed -E 's/ run( |$)/ build\1/' <<<"$command")
  if [[ $build_command == "$command" ]]; then
    echo "test $name has no separate build step: $command" >"$log"
    return 3
  fi
  (cd "$tree" && timeout "$BUILD_TIMEOUT" bash -c "$build_command") >"$log" 2>&1
  case $? in
    0) ;;
    124) return 5 ;;
    *) return 3 ;;
  esac
  (cd "$tree" && timeout "$TIMEOUT" bash -c "$command") >>"$log" 2>&1
  case $? in
    0) return 0 ;;
    124) return 4 ;;
    *) return 1 ;;
  esac
}

# ONE ROW
run_one() {
  local id=$1 file line old new name tree log outcome target
  file=$(field "$id" 2)
  line=$(field "$id" 3)
  old=$(field "$id" 5)
  new=$(field "$id" 6)
  name=$(field "$id" 7)
  tree=$WORK/$id
  log=$WORK/$id.log

  copy_tree "$tree"

  # Edits above a drawn line move it, so the nearest line with the old text is
  # taken and the move is reported
  target=$(OLD="$old" awk -v number="$line" '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR > number ? NR - number : number - NR
      if (best == "" || distance < best) { best = distance; found = NR; tie = 0 }
      else if (distance == best) { tie = 1 }
    }
    END { if (found && !tie) print found }' "$tree/$file")
  if [[ -z $target ]]; then
    outcome="not applied, the old text is not in $file or not in one nearest place"
  else
    NEW="$new" awk -v number="$target" '
      NR == number { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
      { print }' "$tree/$file" >"$tree/$file.mutant"
    mv "$tree/$file.mutant" "$tree/$file"
    run_test "$tree" "$name" "$log"
    case $? in
      0) outcome="survived" ;;
      1) outcome="killed" ;;
      3) outcome="no kill, build error" ;;
      4) outcome="no kill, test time-out after $TIMEOUT s" ;;
      5) outcome="no kill, build time-out after $BUILD_TIMEOUT s" ;;
    esac
    if [[ $target != "$line" ]]; then
      outcome="$outcome (applied on line $target, the table says $line)"
    fi
  fi
  rm -rf "$tree"
  echo "$outcome" >"$WORK/$id.result"
  echo "$id $name: $outcome" >&2
}

# The baseline runs in the working tree and reuses the build of make test
baseline_one() {
  local name=$1 outcome
  run_test . "$name" "$WORK/baseline_$name.log"
  case $? in
    0) outcome="passes" ;;
    4 | 5) outcome="times out" ;;
    *) outcome="fails" ;;
  esac
  echo "$outcome" >"$WORK/baseline_$name.result"
}

# The whole file is read before anything runs, so editing it during a run is safe
main() {
  if [[ ${1:-} == --one ]]; then
    run_one "$2"
    exit 0
  fi
  if [[ ${1:-} == --baseline ]]; then
    baseline_one "$2"
    exit 0
  fi

  # SELECTION
  [[ -f $TABLE ]] || { echo "error: $TABLE is missing" >&2; exit 1; }
  if (($# > 0)); then
    ids=("$@")
  elif [[ ${MUTANTS:-} == all ]]; then
    mapfile -t ids < <(awk -F'\t' '$1 ~ /^m[0-9]+$/ { print $1 }' "$TABLE")
  else
    [[ -f $CI_LIST ]] || { echo "error: $CI_LIST is missing" >&2; exit 1; }
    mapfile -t ids < <(grep -v '^#' "$CI_LIST" | awk 'NF { print $1 }')
  fi
  if ((${#ids[@]} == 0)); then
    echo "no mutant selected"
    echo "0 passed, 0 failed"
    exit 1
  fi

  runnable=()
  for id in "${ids[@]}"; do
    [[ -n $(field "$id" 1) ]] || { echo "error: $id is not in $TABLE" >&2; exit 1; }
    case $(field "$id" 8) in
      waived* | equivalent* | dropped*) ;;
      *) runnable+=("$id") ;;
    esac
  done

  mkdir -p "$WORK"
  rm -f "$WORK"/*.result

  # The unchanged tree must pass every test used, or a kill means nothing
  if ((${#runnable[@]} > 0)); then
    for id in "${runnable[@]}"; do field "$id" 7; done | sort -u |
      xargs -P "$JOBS" -I{} bash scripts/mutants.sh --baseline {}
    printf '%s\n' "${runnable[@]}" | xargs -P "$JOBS" -I{} bash scripts/mutants.sh --one {}
  fi

  # SUMMARY
  passed=0
  failed=0
  for id in "${ids[@]}"; do
    name=$(field "$id" 7)
    state=$(field "$id" 8)
    case $state in
      waived* | equivalent* | dropped*)
        echo "SKIP $id $name: $state"
        continue
        ;;
    esac
    baseline=$(cat "$WORK/baseline_$name.result" 2>/dev/null || echo "did not run")
    outcome=$(cat "$WORK/$id.result" 2>/dev/null || echo "did not run")
    if [[ $baseline != passes ]]; then
      failed=$((failed + 1))
      echo "FAIL $id $name: $outcome, but the test $baseline without the fault, log $WORK/baseline_$name.log"
    elif [[ $outcome == killed* ]]; then
      passed=$((passed + 1))
      echo "PASS $id $name: killed"
    else
      failed=$((failed + 1))
      echo "FAIL $id $name: $outcome, log $WORK/$id.log"
    fi
  done
  echo "$passed passed, $failed failed"
  ((failed == 0))
}

main "$@"
