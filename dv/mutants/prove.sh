#!/usr/bin/env bash
# Prove a row of dv/mutants/mutants.tsv equivalent with its script in dv/mutants/eqy or dv/mutants/sby
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
work=${MUTANT_WORK:-$root/build/mutants}
limit=${PROVE_LIMIT:-3600}
check_limit=${CHECK_LIMIT:-900}
id=${1:?usage: prove.sh ID}
script=$root/dv/mutants/eqy/$id.eqy
check_script=$root/dv/mutants/eqy/${id}_check.eqy
sby_script=$root/dv/mutants/sby/$id.sby

IFS=$'\t' read -r _ _ _ file number old new _ < <(grep -v '^#' "$table" | awk -F '\t' -v id="$id" '$1 == id')
[ -n "${file:-}" ] || { echo "prove.sh: no row $id"; exit 1; }

# The last line is the result that run.sh reports, so the log tail goes before it.
not_proved() {
  tail -n 5 "$2"
  echo "$id not proved, $1, see $2"
  exit 1
}

# Every proof must carry a failing variant (the task check of its sby script, or <id>_check.eqy
# beside its eqy script) that takes away the rule or the difference the proof rests on. It runs
# after the proof and must fail, because a harness that sees no difference proves anything. A row
# without one is not proved.

# An sby proof covers the consumer of the changed signal, so its task prove runs on the RTL as it
# is. The row must still apply, or the proof would speak for a line that is gone.
if [ -f "$sby_script" ]; then
  command -v sby >/dev/null || { echo "prove.sh: sby is missing"; exit 1; }
  current=$(sed -n "${number}p" "$root/$file" | sed 's/^[ \t]*//; s/[ \t]*$//')
  [ "$current" = "$old" ] || { echo "prove.sh: $id does not apply to $file:$number"; exit 1; }
  awk '/^\[/ { tasks = ($0 == "[tasks]"); next } tasks && $1 == "check" { found = 1 } END { exit !found }' "$sby_script" ||
    { echo "$id not proved, $id.sby has no task check"; exit 1; }
  dir=$work/$id-sby
  rm -rf "$dir"
  mkdir -p "$dir"

  start=$(date +%s)
  (cd "$root/dv/mutants/sby" && TMPDIR=/tmp MUTANT_ID="$id" timeout -k 10 "$limit" sby -f "$id.sby" prove -d "$dir/proof") >"$dir/sby.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    not_proved "sby ran past ${limit} s" "$dir/sby.log"
  elif [ $status -ne 0 ] || ! grep -q "^PASS" "$dir/proof/status" 2>/dev/null; then
    not_proved "sby exit status $status after $seconds s" "$dir/sby.log"
  fi
  proved="sby passed in $seconds s"

  # An expected failure ends with exit status 0 and FAIL in the status file. A check that passes
  # ends with 1 and PASS, and a broken one with 16 and ERROR.
  start=$(date +%s)
  (cd "$root/dv/mutants/sby" && TMPDIR=/tmp MUTANT_ID="$id" timeout -k 10 "$check_limit" sby -f "$id.sby" check -d "$dir/check") >"$dir/check.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  verdict=$(awk '{ print $1; exit }' "$dir/check/status" 2>/dev/null)
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    not_proved "$proved, but its check ran past ${check_limit} s without failing" "$dir/check.log"
  elif [ "${verdict:-}" = PASS ]; then
    not_proved "$proved, but its check passed in $seconds s, so the harness sees no difference" "$dir/check.log"
  elif [ $status -ne 0 ] || [ "${verdict:-}" != FAIL ]; then
    not_proved "$proved, but its check ended with ${verdict:-no status}, exit status $status" "$dir/check.log"
  fi
  echo "$id equivalent, $proved, check failed as expected in $seconds s"
  exit 0
fi

[ -f "$script" ] || { echo "prove.sh: no proof script for $id"; exit 1; }
command -v eqy >/dev/null || { echo "prove.sh: eqy is missing"; exit 1; }
[ -f "$check_script" ] || { echo "$id not proved, there is no ${id}_check.eqy"; exit 1; }

# gold is the RTL as it is, gate the same with the row applied
dir=$work/$id-eqy
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate" "$dir/env"
cp -r "$root/rtl" "$dir/gold/"
cp -r "$root/rtl" "$dir/gate/"
cp "$root"/dv/mutants/eqy/*.v "$dir/env/"
current=$(sed -n "${number}p" "$dir/gold/$file" | sed 's/^[ \t]*//; s/[ \t]*$//')
[ "$current" = "$old" ] || { echo "prove.sh: $id does not apply to $file:$number"; exit 1; }
NEW=$new awk -v number="$number" '
  FNR == number {
    match($0, /^[ \t]*/)
    $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
  }
  { print }' "$dir/gold/$file" >"$dir/gate/$file"

# The multithreaded opt_clean of this Yosys crashes at random, see the elab rule.
start=$(date +%s)
(cd "$dir" && YOSYS_MAX_THREADS=1 TMPDIR=/tmp timeout -k 10 "$limit" eqy -j "${EQY_JOBS:-2}" -d proof "$script") >"$dir/eqy.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  not_proved "eqy ran past ${limit} s" "$dir/eqy.log"
elif [ $status -ne 0 ] || [ ! -f "$dir/proof/PASS" ]; then
  not_proved "eqy exit status $status after $seconds s" "$dir/eqy.log"
fi
proved="eqy passed in $seconds s"

# The check must end in FAIL (exit status 2) with at least one partition found not equivalent.
# Partitions that are only unknown show no difference, and an error in any of them fails it.
start=$(date +%s)
(cd "$dir" && YOSYS_MAX_THREADS=1 TMPDIR=/tmp timeout -k 10 "$check_limit" eqy -j "${EQY_JOBS:-2}" -d check "$check_script") >"$dir/check.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
differ=$(grep -c "partitions not equivalent" "$dir/check.log")
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  not_proved "$proved, but its check ran past ${check_limit} s without failing" "$dir/check.log"
elif [ -f "$dir/check/PASS" ]; then
  not_proved "$proved, but its check passed in $seconds s, so the harness sees no difference" "$dir/check.log"
elif grep -q "encountered an error" "$dir/check.log" || [ $status -ne 2 ] || [ ! -f "$dir/check/FAIL" ]; then
  not_proved "$proved, but its check did not run through, exit status $status" "$dir/check.log"
elif [ "$differ" -eq 0 ]; then
  not_proved "$proved, but its check found no partition that differs" "$dir/check.log"
fi
[ "$differ" -eq 1 ] && found="1 partition differs" || found="$differ partitions differ"
echo "$id equivalent, $proved, check failed as expected in $seconds s ($found)"
exit 0
