#!/usr/bin/env bash
# Draw one-line RTL faults for mutation testing into dv/mutants/mutants.tsv
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/dv/mutants/mutants.tsv
seed=quadrant-npu
append=0
control_rows=15
datapath_rows=15
unit_cap=5

usage() {
  echo "usage: draw.sh [--out FILE] [--seed TEXT] [--append N] [--list]" >&2
  exit 2
}

list_only=0
while [ $# -gt 0 ]; do
  case $1 in
    --out) out=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --append) append=$2; shift 2 ;;
    --list) list_only=1; shift ;;
    *) usage ;;
  esac
done

# Catching test of a unit, a make command run from the top of the tree. The array, dma,
# spad and wb rows use make -f from the top, the cmd, dist and vec rows make -C.
test_of() {
  case $1 in
    array | dma | spad | wb) echo "make -f dv/unit/$1/Makefile run" ;;
    cmd | dist | vec) echo "make -C dv/unit/$1 run" ;;
    regs) echo "make -C dv/tb run TEST=regs" ;;
    upd) echo "make -C dv/tb run TEST=conv_layer" ;;
    *) echo "make -C dv/tb tests" ;;
  esac
}

# Candidate lines as unit, file, line, class, old text, new text. The awk program
# finds the region of a line an operator may touch (an if/case condition, the right
# side of an assignment, or the continuation of either) and applies the first
# operator of the list that matches a token there.
list_candidates() {
  cd "$root"
  find rtl -path rtl/include -prune -o -name '*.v' -print | LC_ALL=C sort |
    while read -r file; do head -n 1 "$file" | grep -qi generated || echo "$file"; done |
    xargs awk '
function add(kind, pos, len) {
  ntok++
  skip[ntok] = 0
  tok[ntok] = kind
  tokpos[ntok] = pos
  toklen[ntok] = len
  tokbracket[ntok] = bracket
  toknest[ntok] = nest
}

# tokens of s between from and to, with bracket and paren/brace depth
function scan(s, from, to,    i, c, start, two, three) {
  i = from
  while (i < to) {
    c = substr(s, i, 1)
    three = substr(s, i, 3)
    two = substr(s, i, 2)
    if (c == " ") {
      i++
    } else if (c ~ /[0-9\x27]/) {
      start = i
      while (i < to && substr(s, i, 1) ~ /[0-9_]/) i++
      if (substr(s, i, 1) == "\x27") {
        i++
        if (substr(s, i, 1) ~ /[sS]/) i++
        if (substr(s, i, 1) ~ /[bBoOdDhH]/) i++
        while (i < to && substr(s, i, 1) ~ /[0-9a-fA-FxXzZ_?]/) i++
      }
      add("num", start, i - start)
    } else if (c ~ /[A-Za-z_$`]/) {
      start = i
      while (i < to && substr(s, i, 1) ~ /[A-Za-z0-9_$]/) i++
      add("id", start, i - start)
    } else if (three == "===" || three == "!==" || three == "<<<" || three == ">>>") {
      add(three, i, 3); i += 3
    } else if (two ~ /^(==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*)$/) {
      add(two, i, 2); i += 2
    } else {
      if (c == "]") bracket--
      if (c == ")" || c == "}") nest--
      add(c, i, 1)
      if (c == "[") bracket++
      if (c == "(" || c == "{") nest++
      i++
    }
  }
}

function operand(t) {
  return t > 0 && (tok[t] == "id" || tok[t] == "num" || tok[t] == ")" || tok[t] == "]" || tok[t] == "}")
}

# first operator of the list that applies to a token, or ""
function mutate(s,    k, t, op, text, value, replacement, found) {
  for (k = 1; k <= nops; k++) {
    op = ops[k]
    for (t = first; t <= ntok; t++) {
      if (skip[t]) continue
      text = substr(s, tokpos[t], toklen[t])
      found = 0
      if (op == "bit") {
        if (tok[t] == "num" && text ~ /^[0-9]+$/ && tok[t - 1] == "[" && tok[t + 1] == "]" && operand(t - 2)) {
          value = text + 0
          replacement = value > 0 ? value - 1 : 1
          found = 1
        }
      } else if (tokbracket[t] != 0) {
        continue
      } else if (op == "~") {
        if (tok[t] ~ /~/) {
          replacement = tok[t]
          sub(/~/, "", replacement)
          found = 1
        }
      } else if (op == "1b1" || op == "1b0") {
        if (text == "1\x27b" substr(op, 3, 1)) {
          replacement = "1\x27b" (1 - substr(op, 3, 1))
          found = 1
        }
      } else if (tok[t] == op) {
        if (op ~ /^[-+^]$/ && !operand(t - 1)) continue
        replacement = swap[op]
        found = 1
      }
      if (found) {
        return substr(s, 1, tokpos[t] - 1) replacement substr(s, tokpos[t] + toklen[t])
      }
    }
  }
  return ""
}

function control_target(name) {
  sub(/_s[0-9]+$/, "", name)
  if (name ~ /_(data|tag|addr|index)$/) return 0
  return name ~ /(state|_st$|_ns$|valid|vld|ready|rdy|count|cnt|ptr|busy|done|idle|req|gnt|grant|ack|full|empty|stall|credit|head|tail|enable|start|last|pending|pop|push|fire|take|flush)/ ||
    name ~ /(^|_)(en|end|write)(_|$)/
}

function emit(class, s,    mutated, t, u) {
  if (class == "datapath" && in_reset) return

  # replication counts stay, a changed width does not build
  for (t = first; t < ntok; t++) {
    if (tok[t] != "(" || tok[t - 1] != "{") continue
    for (u = t + 1; u <= ntok && !(tok[u] == ")" && toknest[u] == toknest[t]); u++);
    if (tok[u + 1] == "{") for (; t <= u; t++) skip[t] = 1
  }

  mutated = mutate(s)
  if (mutated == "" || mutated == s) return
  unit = FILENAME
  sub(/^rtl\//, "", unit)
  sub(/\/.*/, "", unit)
  print unit "\t" FILENAME "\t" FNR "\t" class "\t" s "\t" mutated
}

# class of the assignment starting at token first, "" when there is none
function assignment(    t, k, class) {
  for (t = first; t <= ntok && !((tok[t] == "=" || tok[t] == "<=") && toknest[t] == 0 && tokbracket[t] == 0); t++);
  if (t > ntok) return ""
  class = "datapath"
  for (k = first; k < t; k++)
    if (tok[k] == "id" && tokbracket[k] == 0 && control_target(substr(code, tokpos[k], toklen[k]))) class = "control"
  first = t + 1
  return class
}

BEGIN {
  split("== != && || ! ~ < <= > >= + - & | ^ << >> 1b1 1b0 bit", ops, " ")
  nops = 20
  swap["=="] = "!="; swap["!="] = "=="; swap["&&"] = "||"; swap["||"] = "&&"
  swap["!"] = ""; swap["<"] = "<="; swap["<="] = "<"; swap[">"] = ">="; swap[">="] = ">"
  swap["+"] = "-"; swap["-"] = "+"; swap["&"] = "|"; swap["|"] = "&"; swap["^"] = "~^"
  swap["<<"] = ">>"; swap[">>"] = "<<"
  keywords = "^(module|endmodule|input|output|inout|parameter|localparam|genvar|integer|function|endfunction|task|endtask|generate|endgenerate|begin|end|endcase|for|while|repeat|always|initial|default)$"
}

FNR == 1 { pending = ""; comment = 0; reset_name = "rst_n"; blocks = 0; reset_block = -1; reset_next = 0 }

{
  line = $0
  gsub(/^[ \t]+|[ \t]+$/, "", line)
  if (comment) {
    if (line ~ /\*\//) comment = 0
    next
  }
  if (line ~ /^\/\*/ && line !~ /\*\//) { comment = 1; next }
  if (line ~ /\/\*/ || line ~ /\t/) next
  code = line
  sub(/[ ]*\/\/.*$/, "", code)
  if (code == "" || code ~ /^`/) next
  ntok = 0; bracket = 0; nest = 0
  scan(code, 1, length(code) + 1)

  # reset branches, tracked through begin and end
  if (match(code, /negedge [A-Za-z0-9_]+/)) reset_name = substr(code, RSTART + 8, RLENGTH - 8)
  in_reset = reset_next || reset_block >= 0
  reset_next = 0
  for (t = 1; t <= ntok; t++) {
    if (tok[t] != "id") continue
    word = substr(code, tokpos[t], toklen[t])
    if (word == "begin") blocks++
    if (word == "end") blocks--
    if (word == "end" && blocks == reset_block) reset_block = -1
  }

  # continuation of an open condition or assignment
  first = 1
  if (pending == "condition") {
    for (t = 1; t <= ntok && !(tok[t] == ")" && toknest[t] + depth == 0); t++);
    depth += nest
    if (t <= ntok) pending = ""
    ntok = t - 1
    emit("control", code)
    next
  }
  if (pending != "") {
    emit(pending, code)
    if (code ~ /;$/) pending = ""
    next
  }

  # leading end, else and case labels
  while (first <= ntok && tok[first] == "id" && substr(code, tokpos[first], toklen[first]) ~ /^(end|else|begin)$/) first++
  for (t = first; t <= ntok && tok[t] != ":" && tok[t] != "=" && tok[t] != "<=" && tok[t] != "(" && tok[t] != "?"; t++);
  if (t <= ntok && tok[t] == ":" && toknest[t] == 0 && tokbracket[t] == 0) first = t + 1
  if (first > ntok) next
  word = substr(code, tokpos[first], toklen[first])
  if (word ~ keywords) next

  # The reset test itself is no candidate, every test would catch it. Reset values
  # of datapath registers are skipped too, the design may leave them without reset.
  if (word == "if" && substr(code, tokpos[first + 2]) ~ ("^! *" reset_name "\\)")) {
    for (t = first + 2; tok[t] != ")"; t++);
    if (t == ntok) { reset_next = 1; next }
    if (substr(code, tokpos[t + 1]) ~ /^begin/) { reset_block = blocks - 1; next }
    first = t + 1
    in_reset = 1
    class = assignment()
    if (class != "") emit(class, code)
    next
  }

  # if and case conditions
  if (word ~ /^(if|case|casez|casex)$/ && tok[first + 1] == "(") {
    for (t = first + 2; t <= ntok && !(tok[t] == ")" && toknest[t] == 0); t++);
    if (t > ntok) { pending = "condition"; depth = nest }

    # a statement on the same line contributes its right side only
    for (k = t; k <= ntok && !((tok[k] == "=" || tok[k] == "<=") && toknest[k] == 0); k++);
    for (; t <= ntok && t <= k; t++) skip[t] = 1
    first += 2
    emit("control", code)
    next
  }

  class = assignment()
  if (class == "") next
  emit(class, code)
  if (code !~ /;$/) pending = class
}
'
}

if [ $list_only = 1 ]; then
  list_candidates
  exit 0
fi

# existing rows stay, new rows continue the numbering
existing=""
next_id=1
if [ "$append" -gt 0 ]; then
  [ -f "$out" ] || { echo "draw.sh: $out does not exist" >&2; exit 1; }
  existing=$(grep -v '^#' "$out" | tail -n +2 | cut -f 4,6 || true)
  last=$(grep -v '^#' "$out" | tail -n +2 | cut -f 1 | sed 's/^m//' | sort -n | tail -1)
  next_id=$((10#${last:-0} + 1))
  control_rows=$(((append + 1) / 2))
  datapath_rows=$((append / 2))
elif [ -f "$out" ]; then
  echo "draw.sh: $out exists, use --append N to add rows" >&2
  exit 1
fi

# Shuffle with a byte stream derived from the seed so that the draw repeats exactly.
seeded_bytes() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

picked=$(
  list_candidates | shuf --random-source=<(seeded_bytes) |
    awk -F '\t' -v existing="$existing" -v control="$control_rows" -v datapath="$datapath_rows" \
      -v cap="$unit_cap" -v required="$([ "$append" -gt 0 ] || echo 'cmd dma spad dist array wb vec upd regs')" '
    BEGIN {
      n = split(existing, rows, "\n")
      for (i = 1; i <= n; i++) { split(rows[i], f, "\t"); taken[f[1] "\t" f[2]] = 1 }
      quota["control"] = control
      quota["datapath"] = datapath
      split(required, units, " ")
      for (i in units) needed[units[i]] = 1
    }
    { line[NR] = $0; unit[NR] = $1; class[NR] = $4; key[NR] = $2 "\t" $5 }
    function take(i) {
      if (taken[key[i]] || quota[class[i]] == 0) return
      taken[key[i]] = 1
      quota[class[i]]--
      count[unit[i]]++
      print line[i]
    }
    END {
      # one line of every unit first, then up to the cap, then anything
      for (i = 1; i <= NR; i++) if ((unit[i] in needed) && !count[unit[i]]) take(i)
      for (i = 1; i <= NR; i++) if (count[unit[i]] < cap) take(i)
      for (i = 1; i <= NR; i++) take(i)
      if (quota["control"] + quota["datapath"] > 0) print "short by " quota["control"] + quota["datapath"] > "/dev/stderr"
      for (u in needed) if (!count[u]) print "no candidate line in unit " u > "/dev/stderr"
    }'
)

if [ "$append" -eq 0 ]; then
  mkdir -p "$(dirname "$out")"
  {
    echo "# Deliberate test bugs. dv/mutants/run.sh applies each to a copy of the tree, never to rtl/."
    printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\tstatus\n'
  } >"$out"
fi

echo "$picked" | LC_ALL=C sort -t $'\t' -k2,2 -k3,3n | while IFS=$'\t' read -r unit file number class old new; do
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$unit" "$class" "$file" "$number" "$old" "$new" "$(test_of "$unit")"
  next_id=$((next_id + 1))
done >>"$out"

echo "draw.sh: $(echo "$picked" | grep -c . || true) rows written to $out"
