#!/usr/bin/env bash
# Prove a row of dv/mutants/mutants.tsv equivalent with its eqy script dv/mutants/eqy/<id>.eqy
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
work=${MUTANT_WORK:-$root/build/mutants}
id=${1:?usage: prove.sh ID}
script=$root/dv/mutants/eqy/$id.eqy

[ -f "$script" ] || { echo "prove.sh: no proof script for $id"; exit 1; }
command -v eqy >/dev/null || { echo "prove.sh: eqy is missing"; exit 1; }
IFS=$'\t' read -r _ _ _ file number old new _ < <(grep -v '^#' "$table" | awk -F '\t' -v id="$id" '$1 == id')
[ -n "${file:-}" ] || { echo "prove.sh: no row $id"; exit 1; }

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
