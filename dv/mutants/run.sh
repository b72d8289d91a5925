#!/usr/bin/env bash
# Run the drawn RTL faults of dv/mutants/mutants.tsv, each on its own copy of the tree
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
export MUTANT_TABLE=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
export MUTANT_WORK=${MUTANT_WORK:-$root/build/mutants}
export MUTANT_LIMIT=${MUTANT_LIMIT:-1800}
export MUTANT_BUILD_LIMIT=${MUTANT_BUILD_LIMIT:-3600}
jobs=2
units=${MUTANT_UNITS:-}
ids=""

usage() {
  echo "usage: run.sh [-j N] [-t SECONDS] [--table FILE] [--work DIR] [ID | UNIT ...]" >&2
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

# build, then run, one test in a tree; prints the class and a detail line
run_test() {
  local tree=$1 build=$2 test=$3 log=$4 option folder goal status
  read -r _ option folder goal <<<"$test"
  mkdir -p "$build"

  # shellcheck disable=SC2086
  (cd "$tree" && timeout -k 10 "$MUTANT_BUILD_LIMIT" make $option "$folder" ROOT="$tree" BUILD="$build") >"$log.build" 2>&1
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

# the unchanged tree must pass, or none of its mutants can be classified
baseline() {
  local name dir result
  name=base-$(echo "$1" | tr -c 'A-Za-z0-9_\n' '_')
  dir=$MUTANT_WORK/$name
  copy_tree "$dir/tree"
  result=$(run_test "$dir/tree" "$dir/build" "$1" "$dir/test.log")
  rm -rf "$dir/build"
  [ "$result" = survived ] && result=pass || result="fail $result"
  printf '%s\t%s\n' "$1" "$result" >"$dir/result"
  echo "baseline $1: $result"
}

one() {
  local id unit class file number old new test status dir tree result current
  IFS=$'\t' read -r id unit class file number old new test status < <(rows | awk -F '\t' -v id="$1" '$1 == id')
  dir=$MUTANT_WORK/$id
  tree=$dir/tree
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

while [ $# -gt 0 ]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    -t) export MUTANT_LIMIT=$2; shift 2 ;;
    --table) MUTANT_TABLE=$(realpath "$2"); shift 2 ;;
    --work) MUTANT_WORK=$(realpath -m "$2"); shift 2 ;;
    -*) usage ;;
    m[0-9]*) ids="$ids $1"; shift ;;
    *) units="$units $1"; shift ;;
  esac
done

[ -f "$MUTANT_TABLE" ] || { echo "run.sh: no table $MUTANT_TABLE" >&2; exit 2; }
mkdir -p "$MUTANT_WORK"

# rows of the run, proved or waived rows are reported and not run
selected=$(rows | awk -F '\t' -v ids="$ids" -v units="$units" '
  BEGIN { split(ids, i, " "); for (k in i) id[i[k]] = 1; split(units, u, " "); for (k in u) unit[u[k]] = 1 }
  (ids == "" && units == "") || ($1 in id) || ($2 in unit)')
[ -n "$selected" ] || { echo "run.sh: no row selected" >&2; exit 2; }
waived=$(rows | awk -F '\t' '$9 ~ /^waived/' | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "run.sh: $waived rows are waived, at most two may be" >&2
  exit 1
fi
echo "$selected" | awk -F '\t' '$9 ~ /^(equivalent|waived)/ { printf "%-4s %-6s %s\n", $1, $2, $9 }'
to_run=$(echo "$selected" | awk -F '\t' '$9 !~ /^(equivalent|waived)/')

failed=0
if [ -n "$to_run" ]; then
  echo "$to_run" | cut -f 8 | sort -u | xargs -d '\n' -P "$jobs" -n 1 "$0" --baseline
  while IFS= read -r test; do
    result=$(cat "$MUTANT_WORK"/base-*/result | awk -F '\t' -v test="$test" '$1 == test { print $2 }')
    [ "$result" = pass ] && continue
    echo "run.sh: the unchanged tree fails \"$test\", its mutants are not run" >&2
    to_run=$(echo "$to_run" | awk -F '\t' -v test="$test" '$8 != test')
    failed=1
  done < <(echo "$to_run" | cut -f 8 | sort -u)
fi

if [ -n "$to_run" ]; then
  for id in $(echo "$to_run" | cut -f 1); do rm -f "$MUTANT_WORK/$id/result"; done
  echo "$to_run" | cut -f 1 | xargs -P "$jobs" -n 1 "$0" --one
  for id in $(echo "$to_run" | cut -f 1); do
    cat "$MUTANT_WORK/$id/result" 2>/dev/null || printf '%s\t?\tunclassified\n' "$id"
  done >"$MUTANT_WORK/results.tsv"
else
  : >"$MUTANT_WORK/results.tsv"
fi

# a survivor of a row marked open is reported, it stands in the README known issues
open_ids=$(rows | awk -F '\t' '$9 ~ /^open/ { printf "%s ", $1 }')
awk -F '\t' -v open="$open_ids" '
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
    printf "mutants: %d killed, %d survived, %d no-build, %d timeout\n",
      count["killed"], count["survived"], count["no-build"], count["timeout"]
    exit (count["survived"] + count["timeout"] + count["no-build"] + count["line-gone"] + count["unclassified"] > 0)
  }' "$MUTANT_WORK/results.tsv" || failed=1
exit $failed
