#!/usr/bin/env bash
set -u

: "${BUILD:?}" "${OUT:?}" "${MAKE:=make}" "${TEST_TIMEOUT:=1800}"
known_file=dv/tests/known_failures.txt
log_dir=$OUT/logs
mkdir -p "$log_dir"

passed=0
failed=0
known=0

is_known() {
  [[ -f $known_file ]] && grep -qE "^$BUILD[[:space:]]+$1([[:space:]]|$)" "$known_file"
}

# a run passes only with exit code 0 and exactly one TEST line, which names the test that
# was asked for and says PASSED; a misspelt plusarg that falls back to another test fails
judge() {
  local name=$1 log=$2 rc=$3 lines cause
  lines=$(grep -E '^TEST [^ ]+ (PASSED|FAILED)' "$log")
  if [[ $rc -eq 124 ]]; then
    echo "timed out after ${TEST_TIMEOUT} s"
  elif [[ -z $lines ]]; then
    # the first error the simulator or the testbench printed is the reason
    cause=$(grep -m1 -E '^%Error|^%Fatal|^error:|[Ss]egmentation fault|[Aa]ssertion' "$log" | cut -c1-240)
    echo "no TEST line (exit code $rc)${cause:+: $cause}"
  elif [[ $(wc -l <<<"$lines") -ne 1 ]]; then
    echo "more than one TEST line"
  elif [[ $lines != "TEST $name "* ]]; then
    echo "TEST line of another test: ${lines:0:160}"
  elif [[ $lines != *" PASSED" ]]; then
    echo "${lines#TEST * FAILED: }"
  elif [[ $rc -ne 0 ]]; then
    echo "exit code $rc after PASSED"
  fi
}

record() {
  local key=$1 name=$2 reason=$3
  if [[ -z $reason ]]; then
    passed=$((passed + 1))
    echo "PASS $name"
  elif is_known "$key"; then
    known=$((known + 1))
    echo "KNOWN FAIL $name: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $name: $reason"
  fi
}

# wall time of every build and run, one line each, printed at the end
times_file=$log_dir/times.txt
rm -f "$times_file"

timed() {
  local name=$1 start=$SECONDS status
  shift
  "$@"
  status=$?
  echo "$name $((SECONDS - start))" >>"$times_file"
  return $status
}

print_times() {
  [[ -f $times_file ]] || return 0
  sort -k3,3nr -t' ' "$times_file" | awk '{ printf "time %s %s: %d s\n", $1, $2, $3 }'
}

run_binary() {
  local name=$1 seed=$2 log=$3 binary=$4 rc
  shift 4
  timed "run $(basename "$log" .log)" \
    timeout --kill-after=10 "$TEST_TIMEOUT" "$binary" +verilator+rand+reset+2 \
    "+verilator+seed+$seed" "+UMT_SEED=$seed" +UMT_CASES=dv/tests/cases \
    ${COV_DIR:+"+verilator+coverage+file+$COV_DIR/$(basename "$log" .log).dat"} "$@" \
    </dev/null >"$log" 2>&1
  rc=$?
  judge "$name" "$log" "$rc"
}

build_tb() {
  timed "build tb" $MAKE --no-print-directory tb-build BUILD="$BUILD" >"$log_dir/tb_build.log" 2>&1
}

build_unit() {
  timed "build unit_$1" $MAKE --no-print-directory unit-build BUILD="$BUILD" UNIT="$1" >"$log_dir/unit_$1_build.log" 2>&1
}

run_test() {
  local test=$1 seed=$2 log=${3:-$log_dir/$1_$2.log}
  local extra=()
  shift 3 2>/dev/null || shift $#
  case $test in
    noise_only | bler_awgn) extra=(+UMT_MAX_CYCLES=80000000 "+UMT_FRAMES=$OUT/bler_frames") ;;
    bler_awgn_short) extra=("+UMT_FRAMES=$OUT/bler_frames") ;;
    pbch_noise | bler_pbch) extra=(+UMT_MAX_CYCLES=80000000 "+UMT_FRAMES=$OUT/pbch_frames") ;;
  esac
  run_binary "$test" "$seed" "$log" "$OUT/tb/Vumt_tb" "+UMT_TEST=$test" "${extra[@]}" "$@"
}

# the figures a test prints, shown after its verdict
show_results() {
  grep -E '^(noise_only|bler|false DCI|slot_throughput|decode time[^:]*|result):' "$1" 2>/dev/null
}

# shard i runs with seed 100 x seed + i; each shard must pass and print its counts, and
# the merge judges the counts of all shards together
run_sharded() {
  local test=$1 seed=$2 shards=$3 index reason shard_log merged merge_log
  local reasons=() first=""
  for ((index = 0; index < shards; index++)); do
    shard_log=$log_dir/${test}_${seed}_shard$index.log
    run_test "$test" $((100 * seed + index)) "$shard_log" "+UMT_SHARDS=$shards" "+UMT_SHARD=$index" \
      >"$log_dir/${test}_${seed}_shard$index.verdict" &
  done
  wait
  merged=$log_dir/${test}_${seed}_shards.txt
  : >"$merged"
  for ((index = 0; index < shards; index++)); do
    shard_log=$log_dir/${test}_${seed}_shard$index.log
    reason=$(cat "$log_dir/${test}_${seed}_shard$index.verdict")
    if [[ -z $reason ]] && ! grep -qE '^ACC [a-z]+ (total|point) ' "$shard_log"; then
      reason="printed no result line"
    fi
    grep -E '^ACC ' "$shard_log" >>"$merged"
    echo "shard $index (seed $((100 * seed + index))): ${reason:-passed}" \
      "$(sed -n 's/^result: \(shard .*\)/(\1)/p' "$shard_log")" >&2
    [[ -n $reason && -z $first ]] && first="shard $index: $reason"
  done
  merge_log=$log_dir/${test}_${seed}_merge.log
  reason=$(run_test "$test" "$seed" "$merge_log" "+UMT_SHARDS=$shards" "+UMT_MERGE=$merged")

  # a failed shard leaves its counts out, so the merged table is no result
  if [[ -n $first ]]; then
    echo "partial table: the shards that failed are left out, so these figures are no result" >&2
    show_results "$merge_log" | sed 's/^/partial /' >&2
  else
    show_results "$merge_log" >&2
  fi
  [[ -n $reason && -z $first ]] && first="merge: $reason"
  echo "$first"
}

run_unit() {
  local unit=$1 seed=$2 log=$log_dir/unit_$1_$2.log
  run_binary "$unit" "$seed" "$log" "$OUT/unit/$unit/Vumt_${unit}_tb"
}

finish() {
  print_times
  [[ $known -gt 0 ]] && echo "known failures: $known"
  echo "$passed passed, $failed failed"
  [[ $failed -eq 0 ]]
  exit
}

case ${1:-suite} in
  test)
    if ! build_tb; then
      record "$2" "$2 $3" "testbench build failed, see $log_dir/tb_build.log"
    elif [[ ${SHARDS:-1} -gt 1 ]]; then
      start=$(date +%s)
      reason=$(run_sharded "$2" "$3" "$SHARDS")
      echo "$SHARDS shards, $(($(date +%s) - start)) s wall time"
      record "$2" "$2 $3" "$reason"
    else
      start=$(date +%s)
      reason=$(run_test "$2" "$3")
      show_results "$log_dir/$2_$3.log"
      echo "$(($(date +%s) - start)) s wall time"
      record "$2" "$2 $3" "$reason"
    fi
    finish
    ;;
  unit)
    if build_unit "$2"; then
      record "$2" "unit $2" "$(run_unit "$2" "$3")"
    else
      record "$2" "unit $2" "unit build failed, see $log_dir/unit_$2_build.log"
    fi
    finish
    ;;
esac

# suite
if [[ -f $known_file ]]; then
  while read -r build test reason; do
    [[ -z $build || $build == \#* || $build != "$BUILD" ]] && continue
    if [[ -z $reason ]]; then
      record "$known_file" "$known_file" "entry for $test has no reason"
    elif ! grep -qw -- "$test" doc/known_issues.rst 2>/dev/null; then
      record "$known_file" "$known_file" "$test is not listed in the known issues"
    fi
  done <"$known_file"
fi

suite=dv/tests/suite_$BUILD.txt
if [[ ${FULL:-0} -eq 1 ]]; then
  full=dv/tests/full_$BUILD.txt
  if [[ -f $suite && -f $full ]]; then
    # a run listed in both is run once, since both copies would write one log
    awk 'NF != 2 || !seen[$1 " " $2]++' "$suite" "$full" >"$log_dir/suite_full.txt"
    suite=$log_dir/suite_full.txt
  elif [[ -f $suite ]]; then
    suite=$full
  fi
fi
units=dv/unit/units.txt
slots=${TEST_SLOTS:-$(( JOBS > 3 ? JOBS / 3 : 1 ))}
result_dir=$log_dir/results
rm -rf "$result_dir"
mkdir -p "$result_dir"
items=()

# every run goes to the background, at most $slots at a time, and leaves its verdict in a file
launch() {
  local index=$1
  shift
  while [[ $(jobs -rp | wc -l) -ge $slots ]]; do
    wait -n
  done
  ("$@" >"$result_dir/$index") &
}

tb_ok=1
if [[ -f $suite ]]; then
  build_tb || tb_ok=0
fi

if [[ ! -f $suite ]]; then
  record "suite_$BUILD" "suite_$BUILD" "$suite is missing"
else
  while read -r test seed extra; do
    [[ -z $test || $test == \#* ]] && continue
    index=${#items[@]}
    items+=("$test|$test $seed")
    if [[ -z $seed || -n $extra ]]; then
      echo "unparsed suite line '$test $seed $extra'" >"$result_dir/$index"
    elif [[ $tb_ok -eq 0 ]]; then
      echo "testbench build failed, see $log_dir/tb_build.log" >"$result_dir/$index"
    else
      launch "$index" run_test "$test" "$seed"
    fi
  done <"$suite"
fi

run_unit_item() {
  if build_unit "$1"; then
    run_unit "$1" 1
  else
    echo "unit build failed, see $log_dir/unit_$1_build.log"
  fi
}

if [[ ! -f $units ]]; then
  record "units" "units" "$units is missing"
else
  # each line names the builds whose CI suite runs the unit, and the full run takes all
  while read -r unit builds; do
    [[ -z $unit || $unit == \#* ]] && continue
    index=${#items[@]}
    if [[ -z $builds || -n $(tr ' ' '\n' <<<"$builds" | grep -vxE 'large|small') ]]; then
      items+=("$unit|unit $unit")
      echo "unparsed unit line '$unit $builds'" >"$result_dir/$index"
    elif [[ ${FULL:-0} -eq 1 || " $builds " == *" $BUILD "* ]]; then
      items+=("$unit|unit $unit")
      launch "$index" run_unit_item "$unit"
    fi
  done <"$units"
fi

wait
for index in "${!items[@]}"; do
  record "${items[$index]%%|*}" "${items[$index]#*|}" "$(cat "$result_dir/$index")"
done

finish
