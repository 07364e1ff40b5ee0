#!/usr/bin/env bash
set -u -o pipefail
cd "$(dirname "$0")/.."

TABLE=mutants/table.tsv
CI_LIST=mutants/ci.list
WORK=build/mutants
JOBS=${MUTANT_JOBS:-$(nproc)}
BUILD_TIMEOUT=${MUTANT_BUILD_TIMEOUT:-3600}
TIMEOUT=${MUTANT_TIMEOUT:-600}
EQY_TIMEOUT=${MUTANT_EQY_TIMEOUT:-1800}
FREE_GB=${MUTANT_FREE_GB:-3}

# BUILD SETTINGS
# Copies build without coverage and at -O0, which compiles the decoder models
# several times faster and leaves every test run under a minute. The flags
# are otherwise those of dv/verilator.mk. The baseline is built the same way
# and first, so the cache already holds every object a mutant leaves alone.
export MUTANT_MAKE_SETTINGS=${MUTANT_MAKE_SETTINGS:-COVERAGE=0 TEST_OPT=${MUTANT_OPT:--O0}}
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}

for tool in git tar timeout make verilator nproc awk; do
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

# A copy holds the files of the working tree, so it matches the baseline run.
# Its build folder is kept, so a second run of the baseline rebuilds little.
copy_tree() {
  if [[ -d $1 ]]; then
    find "$1" -mindepth 1 -maxdepth 1 ! -name build -exec rm -rf {} +
  fi
  mkdir -p "$1"
  git ls-files -z --cached --others --exclude-standard |
    tar -c --null --no-recursion -T - -f - | tar -x -C "$1"
}

# Large builds wait for memory, because other jobs share the machine
wait_for_memory() {
  local available
  while true; do
    available=$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)
    ((available >= FREE_GB)) && return
    sleep 10
  done
}

cache_counts() {
  local hits=0 misses=0
  if [[ -f $1 ]]; then
    hits=$(grep -c -E '^(direct|preprocessed)_cache_hit$' "$1")
    misses=$(grep -c '^cache_miss$' "$1")
  fi
  echo "$hits $misses"
}

# Build and run are split so that a fault which stops the build is never
# taken for a kill, and neither is a time-out. A test that stops on its own
# checks or on its cycle watchdog is a kill.
run_test() {
  local tree=$1 name=$2 log=$3 command build_command start
  command=$(test_command "$tree" "$name")
  if [[ -z $command ]]; then
    echo "test $name is not in dv/tests.list" >"$log"
    return 3
  fi
  build_command=$(sed -E 's/ run( |$)/ build\1/' <<<"$command")
  if [[ $build_command == "$command" ]]; then
    echo "test $name has no separate build step: $command" >"$log"
    return 3
  fi
  command="$command $MUTANT_MAKE_SETTINGS"
  build_command="$build_command $MUTANT_MAKE_SETTINGS"

  wait_for_memory
  start=$SECONDS
  (cd "$tree" && timeout "$BUILD_TIMEOUT" bash -c "$build_command") >"$log" 2>&1
  case $? in
    0) ;;
    124) return 5 ;;
    *) return 3 ;;
  esac
  echo "build seconds $((SECONDS - start))" >>"$log"
  start=$SECONDS
  (cd "$tree" && timeout "$TIMEOUT" bash -c "$command") >>"$log" 2>&1
  case $? in
    0) echo "run seconds $((SECONDS - start))" >>"$log"; return 0 ;;
    124) return 4 ;;
    *) echo "run seconds $((SECONDS - start))" >>"$log"; return 1 ;;
  esac
}

# Edits above a drawn line move it, so the nearest line with the old text is
# taken and the move is reported
apply_mutant() {
  local id=$1 tree=$2 file line old new target
  file=$(field "$id" 2)
  line=$(field "$id" 3)
  old=$(field "$id" 5)
  new=$(field "$id" 6)
  target=$(OLD="$old" awk -v number="$line" '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR > number ? NR - number : number - NR
      if (best == "" || distance < best) { best = distance; found = NR; tie = 0 }
      else if (distance == best) { tie = 1 }
    }
    END { if (found && !tie) print found }' "$tree/$file")
  [[ -n $target ]] || return 1
  NEW="$new" awk -v number="$target" '
    NR == number { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }' "$tree/$file" >"$tree/$file.mutant"
  mv "$tree/$file.mutant" "$tree/$file"
  if [[ $target != "$line" ]]; then
    echo " (applied on line $target, the table says $line)"
  fi
}

# ONE ROW
run_one() {
  local id=$1 name tree log outcome moved counts
  name=$(field "$id" 7)
  tree=$WORK/$id
  log=$WORK/$id.log
  rm -rf "$tree"
  copy_tree "$tree"

  if ! moved=$(apply_mutant "$id" "$tree"); then
    outcome="not applied, the old text is not in $(field "$id" 2) or not in one nearest place"
  else
    export CCACHE_STATSLOG=$PWD/$WORK/$id.ccache
    rm -f "$CCACHE_STATSLOG"
    run_test "$tree" "$name" "$log"
    case $? in
      0) outcome="survived" ;;
      1) outcome="killed" ;;
      3) outcome="no kill, build error" ;;
      4) outcome="no kill, test time-out after $TIMEOUT s" ;;
      5) outcome="no kill, build time-out after $BUILD_TIMEOUT s" ;;
    esac
    read -r hits misses < <(cache_counts "$CCACHE_STATSLOG")
    outcome="$outcome$moved, cache $hits hits $misses misses"
  fi
  rm -rf "$tree"
  echo "$outcome" >"$WORK/$id.result"
  echo "$id $name: $outcome" >&2
}

# An equivalent row is proved again on every run, with the eqy configuration
# named after it. The configuration reads the design from gold/ and the copy
# with the fault from gate/.
prove_one() {
  local id=$1 folder tree outcome status name config
  folder=$WORK/$id.eqy
  tree=$WORK/$id
  rm -rf "$tree" "$folder"
  copy_tree "$tree"
  mkdir -p "$folder"
  if ! command -v eqy >/dev/null; then
    outcome="not proved, eqy not found on PATH"
  elif [[ ! -f mutants/$id.eqy ]]; then
    outcome="not proved, mutants/$id.eqy is missing"
  elif ! apply_mutant "$id" "$tree" >/dev/null; then
    outcome="not applied, the old text is not in $(field "$id" 2) or not in one nearest place"
  else
    ln -s "$PWD" "$folder/gold"
    ln -s "$PWD/$tree" "$folder/gate"
    config=$PWD/mutants/$id.eqy
    (cd "$folder" && timeout "$EQY_TIMEOUT" eqy -j 2 -d run "$config") \
      >"$WORK/$id.log" 2>&1
    # eqy leaves an empty file named after its outcome
    status="no outcome"
    for name in PASS FAIL UNKNOWN TIMEOUT ERROR; do
      [[ -f $folder/run/$name ]] && status=$name
    done
    if [[ $status == PASS ]]; then
      outcome="proved equivalent"
    else
      outcome="not proved, eqy outcome $status"
    fi
  fi
  rm -rf "$tree"
  echo "$outcome" >"$WORK/$id.result"
  echo "$id eqy: $outcome" >&2
}

# The baseline runs in a copy of its own with the settings of the mutants
baseline_one() {
  local name=$1 outcome
  export CCACHE_STATSLOG=$PWD/$WORK/baseline_$name.ccache
  rm -f "$CCACHE_STATSLOG"
  run_test "$WORK/baseline" "$name" "$WORK/baseline_$name.log"
  case $? in
    0) outcome="passes" ;;
    4 | 5) outcome="times out" ;;
    *) outcome="fails" ;;
  esac
  echo "$outcome" >"$WORK/baseline_$name.result"
}

# Decoder and top-level models take longest to build, so they start first
build_rank() {
  case $1 in
    top_*) echo 0 ;;
    decoder_*) echo 1 ;;
    proof_* | window_* | deskew_*) echo 2 ;;
    *) echo 3 ;;
  esac
}

# The whole file is read before anything runs, so editing it during a run is safe
main() {
  case ${1:-} in
    --one) run_one "$2"; exit 0 ;;
    --prove) prove_one "$2"; exit 0 ;;
    --baseline) baseline_one "$2"; exit 0 ;;
  esac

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
  provable=()
  for id in "${ids[@]}"; do
    [[ -n $(field "$id" 1) ]] || { echo "error: $id is not in $TABLE" >&2; exit 1; }
    case $(field "$id" 8) in
      equivalent*) provable+=("$id") ;;
      waived*) ;;
      *) runnable+=("$id") ;;
    esac
  done

  mkdir -p "$WORK"
  rm -f "$WORK"/*.result "$WORK"/*.ccache

  # Proofs run beside the builds on two cores each
  for id in "${provable[@]}"; do
    bash scripts/mutants.sh --prove "$id" &
  done

  # The unchanged tree must pass every test used, or a kill means nothing
  if ((${#runnable[@]} > 0)); then
    copy_tree "$WORK/baseline"
    for id in "${runnable[@]}"; do field "$id" 7; done | sort -u |
      xargs -P "$JOBS" -I{} bash scripts/mutants.sh --baseline {}
    for id in "${runnable[@]}"; do
      echo "$(build_rank "$(field "$id" 7)") $id"
    done | sort -k1,1n -k2,2 | awk '{ print $2 }' |
      xargs -P "$JOBS" -I{} bash scripts/mutants.sh --one {}
  fi
  wait

  # SUMMARY
  passed=0
  failed=0
  for id in "${ids[@]}"; do
    name=$(field "$id" 7)
    state=$(field "$id" 8)
    outcome=$(cat "$WORK/$id.result" 2>/dev/null || echo "did not run")
    case $state in
      waived*)
        echo "SKIP $id $name: $state"
        continue
        ;;
      equivalent*)
        if [[ $outcome == "proved equivalent" ]]; then
          passed=$((passed + 1))
          echo "PASS $id: proved equivalent, log $WORK/$id.log"
        else
          failed=$((failed + 1))
          echo "FAIL $id: $outcome, log $WORK/$id.log"
        fi
        continue
        ;;
    esac
    baseline=$(cat "$WORK/baseline_$name.result" 2>/dev/null || echo "did not run")
    if [[ $baseline != passes ]]; then
      failed=$((failed + 1))
      echo "FAIL $id $name: $outcome, but the test $baseline without the fault, log $WORK/baseline_$name.log"
    elif [[ $outcome == killed* ]]; then
      passed=$((passed + 1))
      echo "PASS $id $name: $outcome"
    else
      failed=$((failed + 1))
      echo "FAIL $id $name: $outcome, log $WORK/$id.log"
    fi
  done
  echo "$passed passed, $failed failed"
  ((failed == 0))
}

main "$@"
