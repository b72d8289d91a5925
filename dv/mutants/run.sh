#!/usr/bin/env bash
# Run the RTL faults of dv/mutants/mutants.tsv, each on its own copy of the tree
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
export MUTANT_TABLE=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
export MUTANT_WORK=${MUTANT_WORK:-$root/build/mutants}
export MUTANT_LIMIT=${MUTANT_LIMIT:-1800}
export MUTANT_BUILD_LIMIT=${MUTANT_BUILD_LIMIT:-3600}
export MUTANT_BASE_BUILD=${MUTANT_BASE_BUILD:-}
jobs=2
units=${MUTANT_UNITS:-}
ids=""

usage() {
  echo "usage: run.sh [-j N] [-t SECONDS] [--table FILE] [--work DIR] [--base-build DIR] [--check] [ID | UNIT ...]" >&2
  exit 2
}

rows() {
  grep -v '^#' "$MUTANT_TABLE" | tail -n +2
}

# copy of the tree the tests can build from
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  for item in rtl dv sw Makefile; do
    [ -e "$root/$item" ] && cp -r "$root/$item" "$1/"
  done
}

# Build, then run, one test in a tree, and print the class and a detail line. The build
# takes the variable settings of the test command (ARRAY_DIM=4, N=4) and no goal.
run_test() {
  local tree=$1 build=$2 test=$3 log=$4 option folder goal settings status
  read -r _ option folder goal <<<"$test"
  settings=$(echo "$goal" | tr ' ' '\n' | grep '=' | tr '\n' ' ')
  mkdir -p "$build"

  # shellcheck disable=SC2086
  (cd "$tree" && timeout -k 10 "$MUTANT_BUILD_LIMIT" make $option "$folder" ROOT="$tree" BUILD="$build" $settings) >"$log.build" 2>&1
  status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "timeout build over ${MUTANT_BUILD_LIMIT}s"
    return
  elif [ $status -ne 0 ]; then
    echo "no-build $(grep -m 1 -E '%Error|error:' "$log.build" | cut -c 1-120)"
    return
  fi

  # shellcheck disable=SC2086
  (cd "$tree" && timeout -k 10 "$MUTANT_LIMIT" make $option "$folder" ROOT="$tree" BUILD="$build" $goal) >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ]; then
    echo "survived"
  elif [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "timeout run over ${MUTANT_LIMIT}s"
  else
    echo "killed $(grep -m 1 -i -E 'fail|watchdog|assert|%Error' "$log" | cut -c 1-120)"
  fi
}

# The unchanged tree must pass, or none of its mutants can be classified. It runs in place,
# and tests that share a make file or folder share one build under MUTANT_BASE_BUILD. CI points
# that at the build folder of make test, so the baseline finds its binaries up to date.
baseline() {
  local key=$1 folder dir result test
  folder=$(echo "$key" | awk '{ print $2 }' | sed 's|/Makefile$||; s|^dv/||')
  dir=$MUTANT_WORK/base-$(echo "$folder" | tr -c 'A-Za-z0-9_\n' '_')
  mkdir -p "$dir"
  : >"$dir/result"
  while IFS= read -r test; do
    result=$(run_test "$root" "$MUTANT_BASE_BUILD/$folder" "$test" "$dir/test-$(echo "$test" | tr -c 'A-Za-z0-9_\n' '_').log")
    [ "$result" = survived ] && result=pass || result="fail $result"
    printf '%s\t%s\n' "$test" "$result" >>"$dir/result"
    echo "baseline $test: $result"
  done < <(awk -v key="$key" '{ split($0, word, " "); if (word[2] " " word[3] == key) print }' "$MUTANT_TESTS")
}

# Every row must still find its old text on its line, the waived and proved rows too. A row
# that cannot apply is reported with what its line holds now and fails the run before any build.
check_rows() {
  local id unit class file number old new test status current where bad=0
  while IFS=$'\t' read -r id unit class file number old new test status; do
    current=$(sed -n "${number}p" "$root/$file" 2>/dev/null | sed 's/^[ \t]*//; s/[ \t]*$//')
    [ "$current" = "$old" ] && continue
    bad=$((bad + 1))
    {
      echo "run.sh: $id does not apply, $file:$number"
      echo "  expected: $old"
      echo "  found:    ${current:-(no such line)}"
      where=$(grep -n -F -x -- "$old" <(sed 's/^[ \t]*//; s/[ \t]*$//' "$root/$file" 2>/dev/null) | cut -d : -f 1 | tr '\n' ' ')
      [ -n "$where" ] && echo "  the old text is now on line(s) $where"
    } >&2
  done < <(rows)
  if [ $bad -gt 0 ]; then
    echo "run.sh: $bad row(s) of $MUTANT_TABLE do not apply, update their line numbers" >&2
    return 1
  fi
  echo "run.sh: all $(rows | wc -l) rows apply"
}

one() {
  local id unit class file number old new test status dir tree result current
  IFS=$'\t' read -r id unit class file number old new test status < <(rows | awk -F '\t' -v id="$1" '$1 == id')
  dir=$MUTANT_WORK/$id
  tree=$dir/tree
  mkdir -p "$dir"

  # a row proved equivalent is proved again against the current RTL
  if [[ $status == equivalent* ]]; then
    if "$root/dv/mutants/prove.sh" "$id" >"$dir/proof.log" 2>&1; then
      result="proved $(tail -n 1 "$dir/proof.log")"
    else
      result="unproved $(tail -n 1 "$dir/proof.log")"
    fi
    printf '%s\t%s\t%s\n' "$id" "$unit" "$result" >"$dir/result"
    printf '%-4s %-6s %-9s %s:%s %s\n' "$id" "$unit" "${result%% *}" "$file" "$number" "${result#"${result%% *}"}"
    return
  fi

  copy_tree "$tree"

  # the old text must still be on its line
  current=$(sed -n "${number}p" "$tree/$file" 2>/dev/null | sed 's/^[ \t]*//; s/[ \t]*$//')
  if [ "$current" != "$old" ]; then
    result="line-gone"
  else
    cp "$tree/$file" "$dir/original.v"
    NEW=$new awk -v number="$number" '
      FNR == number {
        match($0, /^[ \t]*/)
        $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
      }
      { print }' "$dir/original.v" >"$tree/$file"
    if cmp -s "$dir/original.v" "$tree/$file"; then
      result="unclassified the new text equals the old"
    else
      result=$(run_test "$tree" "$dir/build" "$test" "$dir/test.log")
    fi
  fi

  # keep the tree and logs, drop the object files unless the mutant survived
  [ "${result%% *}" = survived ] || rm -rf "$dir/build"
  printf '%s\t%s\t%s\n' "$id" "$unit" "$result" >"$dir/result"
  printf '%-4s %-6s %-9s %s:%s %s\n' "$id" "$unit" "${result%% *}" "$file" "$number" "${result#"${result%% *}"}"
}

case ${1:-} in
  --one) one "$2"; exit 0 ;;
  --baseline) baseline "$2"; exit 0 ;;
esac

check_only=0

while [ $# -gt 0 ]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    -t) export MUTANT_LIMIT=$2; shift 2 ;;
    --table) MUTANT_TABLE=$(realpath "$2"); shift 2 ;;
    --work) MUTANT_WORK=$(realpath -m "$2"); shift 2 ;;
    --base-build) MUTANT_BASE_BUILD=$(realpath -m "$2"); shift 2 ;;
    --check) check_only=1; shift ;;
    -*) usage ;;
    m[0-9]*) ids="$ids $1"; shift ;;
    *) units="$units $1"; shift ;;
  esac
done

[ -f "$MUTANT_TABLE" ] || { echo "run.sh: no table $MUTANT_TABLE" >&2; exit 2; }
[ -n "$MUTANT_BASE_BUILD" ] || MUTANT_BASE_BUILD=$MUTANT_WORK/base
check_rows || exit 1
[ $check_only -eq 1 ] && exit 0
mkdir -p "$MUTANT_WORK"

# rows of the run, waived rows are reported and not run, proved rows are proved again
selected=$(rows | awk -F '\t' -v ids="$ids" -v units="$units" '
  BEGIN { split(ids, i, " "); for (k in i) id[i[k]] = 1; split(units, u, " "); for (k in u) unit[u[k]] = 1 }
  (ids == "" && units == "") || ($1 in id) || ($2 in unit)')
[ -n "$selected" ] || { echo "run.sh: no row selected" >&2; exit 2; }
waived=$(rows | awk -F '\t' '$9 ~ /^waived/' | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "run.sh: $waived rows are waived, at most two may be" >&2
  exit 1
fi
echo "$selected" | awk -F '\t' '$9 ~ /^waived/ { printf "%-4s %-6s %s\n", $1, $2, $9 }'
to_run=$(echo "$selected" | awk -F '\t' '$9 !~ /^waived/')

failed=0
if [ -n "$to_run" ]; then
  export MUTANT_TESTS=$MUTANT_WORK/tests.$$
  echo "$to_run" | awk -F '\t' '$9 !~ /^equivalent/ { print $8 }' | sort -u >"$MUTANT_TESTS"
  awk '{ print $2 " " $3 }' "$MUTANT_TESTS" | sort -u | xargs -r -d '\n' -P "$jobs" -n 1 "$0" --baseline
  while IFS= read -r test; do
    result=$(cat "$MUTANT_WORK"/base-*/result | awk -F '\t' -v test="$test" '$1 == test { print $2 }')
    [ "$result" = pass ] && continue
    echo "run.sh: the unchanged tree fails \"$test\", its mutants are not run" >&2
    to_run=$(echo "$to_run" | awk -F '\t' -v test="$test" '$8 != test')
    failed=1
  done <"$MUTANT_TESTS"
  rm -f "$MUTANT_TESTS"
fi

# Proofs start first and then rows of the top-level testbench, they take longest.
if [ -n "$to_run" ]; then
  for id in $(echo "$to_run" | cut -f 1); do rm -f "$MUTANT_WORK/$id/result"; done
  echo "$to_run" | awk -F '\t' '{ print ($9 ~ /^equivalent/ ? 0 : $8 ~ /dv\/tb/ ? 1 : 2) "\t" $1 }' |
    sort -s -k 1,1n | cut -f 2 |
    xargs -r -P "$jobs" -n 1 "$0" --one
  for id in $(echo "$to_run" | cut -f 1); do
    cat "$MUTANT_WORK/$id/result" 2>/dev/null || printf '%s\t?\tunclassified\n' "$id"
  done >"$MUTANT_WORK/results.tsv"
else
  : >"$MUTANT_WORK/results.tsv"
fi

# a survivor of a row marked open is reported, it stands in the README known issues
open_ids=$(rows | awk -F '\t' '$9 ~ /^open/ { printf "%s ", $1 }')
waived_selected=$(echo "$selected" | awk -F '\t' '$9 ~ /^waived/' | wc -l)
awk -F '\t' -v open="$open_ids" -v waived="$waived_selected" '
  BEGIN { split(open, o, " "); for (k in o) is_open[o[k]] = 1 }
  {
    split($3, word, " ")
    if (word[1] == "survived" && ($1 in is_open)) { count["open"]++; next }
    count[word[1]]++
  }
  END {
    if (count["open"]) print count["open"] " open row(s) survived, see the known issues"
    if (count["line-gone"]) print count["line-gone"] " row(s) whose line is gone"
    if (count["unclassified"]) print count["unclassified"] " row(s) not classified"
    if (count["unproved"]) print count["unproved"] " row(s) marked equivalent failed their proof"
    printf "mutants: %d killed, %d proved, %d waived, %d open, %d survived, %d no-build, %d timeout\n",
      count["killed"], count["proved"], waived, count["open"], count["survived"], count["no-build"],
      count["timeout"]
    exit (count["survived"] + count["timeout"] + count["no-build"] + count["line-gone"] + count["unclassified"] + count["unproved"] > 0)
  }' "$MUTANT_WORK/results.tsv" || failed=1
exit $failed
