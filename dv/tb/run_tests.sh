#!/usr/bin/env bash
# Run top-level tests of one binary in parallel processes
# usage: run_tests.sh BINARY LOG_DIR JOBS LIMIT_SECONDS "RUN ARGUMENTS" TEST[/SHARDS]...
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
rm -f "$logs"/*.log "$logs"/*.result "$logs"/*.cpu

# conv_random/4 becomes four jobs, each running every fourth case (+shard=K/4)
runs=()
for entry in "$@"; do
  if [[ $entry =~ ^([A-Za-z0-9_]+)/([0-9]+)$ ]] && [ "${BASH_REMATCH[2]}" -ge 1 ]; then
    for ((k = 1; k <= BASH_REMATCH[2]; k++)); do runs+=("${BASH_REMATCH[1]}:$k/${BASH_REMATCH[2]}"); done
  elif [[ $entry =~ ^[A-Za-z0-9_]+$ ]]; then
    runs+=("$entry")
  else
    echo "run_tests.sh: bad test name $entry"
    exit 1
  fi
done

# file stem of a run, conv_random.2of4 for a shard
stem() {
  local run=${1/:/.}
  echo "${run/\//of}"
}

# one test or shard, its verdict goes to a result file
one() {
  local run=$1 test=${1%%:*} name shard="" file start status verdict seconds
  name=$test
  if [[ $run == *:* ]]; then
    shard=${run#*:}
    name="$test shard $shard"
  fi
  file=$logs/$(stem "$run")
  start=$(date +%s)
  # The user time goes beside the wall clock, because the wall clock of a loaded machine says
  # little about the test itself.
  TIMEFORMAT=%0U
  # shellcheck disable=SC2086
  { time timeout -k 10 "$limit" "$binary" $arguments +test="$test" ${shard:++shard=$shard} \
      >"$file.log" 2>&1; } 2>"$file.cpu"
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 0 ] && grep -qFx "PASS $name" "$file.log"; then
    verdict="PASS $name"
  elif [ $status -eq 124 ] || [ $status -eq 137 ]; then
    verdict="FAIL $name: wall-clock limit of ${limit} s"
  elif [ $status -gt 128 ]; then
    verdict="FAIL $name: killed by signal $((status - 128))"
  elif [ $status -eq 0 ]; then
    verdict="FAIL $name: exit status 0 without a PASS line"
  else
    verdict=$(grep -m 1 "^FAIL $name" "$file.log" || echo "FAIL $name: exit status $status")
  fi
  # The shell reports a signal in the same stream as the time, so only the last line is the time.
  echo "$verdict ($seconds s, $(tail -n 1 "$file.cpu") s user)" | tee "$file.result"
  rm -f "$file.cpu"
}
export -f one stem
export binary logs limit arguments

printf '%s\n' "${runs[@]}" | xargs -d '\n' -P "$jobs" -I {} bash -c 'one "$1"' _ {}

# A run without a result file died with its shell, which counts as a failure.
pass=0
fail=0
for run in "${runs[@]}"; do
  file=$logs/$(stem "$run")
  if grep -q '^PASS ' "$file.result" 2>/dev/null; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    [ -f "$file.result" ] || echo "FAIL $run: no result"
    echo "--- last lines of $file.log"
    tail -n 15 "$file.log" 2>/dev/null
  fi
done
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
