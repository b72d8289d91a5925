#!/usr/bin/env bash
# Run top-level tests of one binary in parallel processes
# usage: run_tests.sh BINARY LOG_DIR JOBS LIMIT_SECONDS "RUN ARGUMENTS" TEST...
set -uo pipefail

binary=$1
logs=$2
jobs=$3
limit=$4
arguments=$5
shift 5

[ -x "$binary" ] || { echo "run_tests.sh: no binary $binary"; exit 1; }
[ $# -gt 0 ] || { echo "run_tests.sh: no test given"; exit 1; }
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.result

# one test, its verdict goes to a result file
one() {
  local test=$1 start status verdict seconds
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout -k 10 "$limit" "$binary" $arguments +test="$test" >"$logs/$test.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 0 ] && grep -q "^PASS $test\$" "$logs/$test.log"; then
    verdict="PASS $test"
  elif [ $status -eq 124 ] || [ $status -eq 137 ]; then
    verdict="FAIL $test: wall-clock limit of ${limit} s"
  elif [ $status -gt 128 ]; then
    verdict="FAIL $test: killed by signal $((status - 128))"
  elif [ $status -eq 0 ]; then
    verdict="FAIL $test: exit status 0 without a PASS line"
  else
    verdict=$(grep -m 1 "^FAIL $test" "$logs/$test.log" || echo "FAIL $test: exit status $status")
  fi
  echo "$verdict ($seconds s)" | tee "$logs/$test.result"
}
export -f one
export binary logs limit arguments

printf '%s\n' "$@" | xargs -d '\n' -P "$jobs" -I {} bash -c 'one "$1"' _ {}

# A test without a result file died with its shell, which counts as a failure.
pass=0
fail=0
for test in "$@"; do
  if grep -q '^PASS ' "$logs/$test.result" 2>/dev/null; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    [ -f "$logs/$test.result" ] || echo "FAIL $test: no result"
    echo "--- last lines of $logs/$test.log"
    tail -n 15 "$logs/$test.log" 2>/dev/null
  fi
done
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
