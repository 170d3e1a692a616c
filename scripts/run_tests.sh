#!/usr/bin/env bash
# Runs every test of a test list (dv/tests/regress.txt unless REGRESS names another) on the binaries
# of one build folder and prints one line per test and a closing count. Logs go to LOGS, or else to
# the build folder. With COVERAGE_DIR set, each run writes its coverage data there as TEST.SEED.dat.
set -u
build=${1:-build}
jobs=${2:-2}
list=${REGRESS:-dv/tests/regress.txt}
known=dv/tests/known_failures.txt
logs=${LOGS:-$build/logs}
# A run past this many seconds fails, so one stuck test cannot hold the regression past the CI limit.
export test_limit=${TEST_LIMIT:-1200}
mkdir -p "$logs"
[ -n "${COVERAGE_DIR:-}" ] && mkdir -p "$COVERAGE_DIR"

# The mutant stage waits on this mark while the regression runs beside it.
rm -f "$logs/finished"
trap 'touch "$logs/finished"' EXIT

# Longest tests at their lengths in the list and on their builds, by CPU time
longest=(surplus_simin fixed_eight_ports surplus_random activity_fixed8 node_service_reactivate activity_sparse
  window_sizes surplus_headroom ingest_eight_ports window_full_frame node_bytes_walks ingest_random tb_cal)

# A log appears under its final name only once its run has ended, because the mutant stage can read
# it while the regression still runs.
run_one() {
  local build=$1 logs=$2 binary=$3 test=$4 seed=$5
  shift 5
  local exe=$build/$binary/Vtb
  [ "$binary" = tb ] && exe=$build/tb/Vtb_top
  [ "$binary" = plain ] && exe=${PLAIN_BUILD:-$build}/tb/Vtb_top
  local log=$logs/$test.$seed.log
  if [ ! -x "$exe" ]; then
    echo "FAIL $test $seed (no binary $exe)"
    return
  fi
  local coverage=()
  [ -n "${COVERAGE_DIR:-}" ] && [ "$binary" != plain ] && coverage=(+verilator+coverage+file+"$COVERAGE_DIR/$test.$seed.dat")
  local TIMEFORMAT="%0R %0U" times status wall cpu
  times=$({ time timeout "$test_limit" "$exe" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" "${coverage[@]}" "$@" > "$log.part" 2>&1; } 2>&1)
  status=$?
  mv "$log.part" "$log"
  read -r wall cpu <<< "$times"
  local spent="wall $wall s, cpu $cpu s"
  if [ $status -eq 0 ] && grep -q "^TEST PASSED: $test\b" "$log"; then
    echo "PASS $test $seed ($spent)"
  elif [ $status -eq 124 ]; then
    echo "FAIL $test $seed (wall-clock limit of $test_limit s)"
  else
    echo "FAIL $test $seed (exit $status, $(grep -m1 -E 'TEST FAILED|Assertion|%Error|%Fatal' "$log" | cut -c1-160), $spent)"
  fi
}
export -f run_one

# ORDER
# The longest tests start first, then the other top-level tests, so the short unit tests fill the
# last slots.
rank() {
  awk -v longest="${longest[*]}" '
    BEGIN { count = split(longest, names, " "); for (i = 1; i <= count; i++) order[names[i]] = i }
    { print ($2 in order ? order[$2] : ($1 ~ /^(tb|plain)$/ ? 100 : 200)), $0 }'
}

# RUN
results=$(grep -v -E '^\s*(#|$)' "$list" | rank | sort -s -n -k1,1 | cut -d' ' -f2- |
  xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" "$4" "${@:5}"' "$build" "$logs")
echo "$results" | sort -k2

# SUMMARY
passed=0
failed=0
known_failed=0
while read -r verdict test seed rest; do
  [ -z "$verdict" ] && continue
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -q -E "^$test\s" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
done <<< "$results"

echo "known failures (listed in $known): $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
