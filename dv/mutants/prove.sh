#!/usr/bin/env bash
# Prove a row of dv/mutants/mutants.tsv equivalent with its script in dv/mutants/eqy or dv/mutants/sby
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
work=${MUTANT_WORK:-$root/build/mutants}
limit=${PROVE_LIMIT:-1800}
id=${1:?usage: prove.sh ID}
script=$root/dv/mutants/eqy/$id.eqy
sby_script=$root/dv/mutants/sby/$id.sby

IFS=$'\t' read -r _ _ _ file number old new _ < <(grep -v '^#' "$table" | awk -F '\t' -v id="$id" '$1 == id')
[ -n "${file:-}" ] || { echo "prove.sh: no row $id"; exit 1; }

# An sby proof covers the consumer of the changed signal, so its task prove runs on the RTL as it
# is. The row must still apply, or the proof would speak for a line that is gone.
if [ -f "$sby_script" ]; then
  command -v sby >/dev/null || { echo "prove.sh: sby is missing"; exit 1; }
  current=$(sed -n "${number}p" "$root/$file" | sed 's/^[ \t]*//; s/[ \t]*$//')
  [ "$current" = "$old" ] || { echo "prove.sh: $id does not apply to $file:$number"; exit 1; }
  dir=$work/$id-sby
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$(date +%s)
  (cd "$root/dv/mutants/sby" && TMPDIR=/tmp MUTANT_ID="$id" timeout -k 10 "$limit" sby -f "$id.sby" prove -d "$dir/proof") >"$dir/sby.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 0 ] && grep -q "^PASS" "$dir/proof/status" 2>/dev/null; then
    echo "$id equivalent, sby passed in $seconds s"
    exit 0
  fi
  [ $status -eq 124 ] || [ $status -eq 137 ] && echo "prove.sh: sby ran past ${limit}s"
  echo "$id not proved, sby exit status $status after $seconds s, see $dir/sby.log"
  tail -n 5 "$dir/sby.log"
  exit 1
fi

[ -f "$script" ] || { echo "prove.sh: no proof script for $id"; exit 1; }
command -v eqy >/dev/null || { echo "prove.sh: eqy is missing"; exit 1; }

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
(cd "$dir" && YOSYS_MAX_THREADS=1 TMPDIR=/tmp eqy -j "${EQY_JOBS:-2}" -d proof "$script") >"$dir/eqy.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
if [ $status -eq 0 ] && [ -f "$dir/proof/PASS" ]; then
  echo "$id equivalent, eqy passed in $seconds s"
  exit 0
fi
echo "$id not proved, eqy exit status $status after $seconds s, see $dir/eqy.log"
tail -n 5 "$dir/eqy.log"
exit 1
