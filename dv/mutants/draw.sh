#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
work=build/mutants/draw
seed=meldorf-rrm-mutants
mkdir -p "$work"

if [ $# -eq 0 ]; then
  [ -e "$table" ] && { echo "draw.sh: $table exists, rows are drawn once (use: draw.sh add N)" >&2; exit 1; }
  count=30
elif [ "$1" = add ] && [ $# -ge 2 ]; then
  [ -e "$table" ] || { echo "draw.sh: no table to add to" >&2; exit 1; }
  count=$2
  shift 2
else
  echo "usage: draw.sh [add N [FILE...]]" >&2
  exit 2
fi
# Files named after the count limit the draw to a new unit's own files.
only_files=("$@")

# RANDOM SOURCE
# A SHA-256 stream of a fixed seed, so a draw of the same tree gives the same rows on every machine.
random=$work/random.bin
if [ ! -s "$random" ]; then
  for ((i = 0; i < 1024; i++)); do printf '%s:%d' "$seed" "$i" | sha256sum; done |
    cut -c1-64 | sed 's/../\\x&/g' | while read -r hex; do printf '%b' "$hex"; done > "$random"
fi
# each shuf call reads the stream from its own byte offset
window() { tail -c +$(($1 + 1)) "$random"; }

# CANDIDATE LINES: class, file, line, operators that apply
mutate_awk='
function code(s) { sub(/[ \t]*\/\/.*/, "", s); return s }
function words_in(s, w,   t, n, i, c) {
  n = split(s, t, /[^A-Za-z0-9_]+/); c = 0
  for (i = 1; i <= n; i++) if (t[i] == w) c++
  return c
}
function is_if(s) { return s ~ /^[ \t]*(end[ \t]+)?(else[ \t]+)?if[ \t]*\(/ }
function expr_at(s) {
  if (is_if(s)) return 1
  if (match(s, / <= | = /)) return RSTART + RLENGTH
  return 0
}
function swap_at(s, from, to, start,   p) {
  p = index(substr(s, start), from)
  if (!p) return ""
  p += start - 1
  return substr(s, 1, p - 1) to substr(s, p + length(from))
}
function invert(s,   p, i, depth, c) {
  if (!is_if(s) || !match(s, /if[ \t]*\(/)) return ""
  p = RSTART + RLENGTH - 1
  depth = 0
  for (i = p; i <= length(s); i++) {
    c = substr(s, i, 1)
    if (c == "(") depth++
    if (c == ")" && --depth == 0)
      return substr(s, 1, p) "!(" substr(s, p + 1, i - p - 1) "))" substr(s, i + 1)
  }
  return ""
}
function eq_ne(s,   a, b) {
  if (s ~ /===|!==/) return ""
  a = index(s, "=="); b = index(s, "!=")
  if (a && (!b || a < b)) return swap_at(s, "==", "!=", 1)
  if (b) return swap_at(s, "!=", "==", 1)
  return ""
}
function compare(s,   e, best, bp, n, op, p, i, other) {
  e = expr_at(s)
  if (!e) return ""
  n = split(" < | <= | > | >= ", op, "|")
  bp = 0
  for (i = 1; i <= n; i++) {
    p = index(substr(s, e), op[i])
    if (p && (!bp || p < bp || (p == bp && length(op[i]) > length(best)))) { bp = p; best = op[i] }
  }
  if (!bp) return ""
  other[" < "] = " <= "; other[" <= "] = " < "; other[" > "] = " >= "; other[" >= "] = " > "
  return swap_at(s, best, other[best], e)
}
function plus_minus(s,   e) { e = expr_at(s); return e ? swap_at(s, " + ", " - ", e) : "" }
function bump(lit,   q, w, base, digits, v, i, d, out, hexd) {
  hexd = "0123456789abcdef"
  q = index(lit, "'\''")
  if (!q) return lit + 1
  w = substr(lit, 1, q - 1) + 0
  base = tolower(substr(lit, q + 1, 1))
  digits = tolower(substr(lit, q + 2)); gsub(/_/, "", digits)
  if (digits ~ /[xz?]/) return ""
  v = 0
  for (i = 1; i <= length(digits); i++) {
    d = index(hexd, substr(digits, i, 1)) - 1
    v = v * (base == "h" ? 16 : base == "b" ? 2 : 10) + d
  }
  v++
  if (w < 31 && v >= 2 ^ w) return ""
  if (base == "d") return w "'\''d" v
  out = ""
  while (v > 0 || out == "") { d = v % (base == "h" ? 16 : 2); out = substr(hexd, d + 1, 1) out; v = int(v / (base == "h" ? 16 : 2)) }
  while (length(out) < length(digits)) out = "0" out
  return w "'\''" base out
}
function constant(s,   e, rest, pos, lit, prev, nl) {
  e = expr_at(s)
  if (!e) return ""
  rest = substr(s, e); pos = e
  while (match(rest, /[0-9]+('\''[sS]?[bdhBDH][0-9a-fA-F_xXzZ?]+)?/)) {
    prev = substr(s, pos + RSTART - 2, 1)
    lit = substr(rest, RSTART, RLENGTH)
    if (prev !~ /[A-Za-z0-9_$`'\'']/ && (nl = bump(lit)) != "")
      return substr(s, 1, pos + RSTART - 2) nl substr(rest, RSTART + RLENGTH)
    pos += RSTART + RLENGTH - 1
    rest = substr(rest, RSTART + RLENGTH)
  }
  return ""
}
function stuck(s,   e, rest) {
  e = expr_at(s)
  if (!e) return ""
  rest = substr(s, e)
  if (!match(rest, /[A-Za-z_][A-Za-z0-9_]*\[[A-Za-z0-9_]+\]/)) return ""
  if (substr(rest, RSTART + RLENGTH, 1) == "[") return ""
  return substr(s, 1, e + RSTART - 2) "1'\''b0" substr(rest, RSTART + RLENGTH)
}
function next_default(s,   m, name) {
  if (match(s, /^[ \t]*[A-Za-z_][A-Za-z0-9_]*_next[ \t]*=[ \t]*/)) {
    m = substr(s, RSTART, RLENGTH)
    name = m; sub(/^[ \t]*/, "", name); sub(/_next.*/, "", name)
    if (substr(s, RLENGTH + 1) ~ "^" name "_reg[ \t]*;[ \t]*$") return m "0;"
    if (substr(s, RLENGTH + 1) ~ /^([0-9]*'\''[bdh]0+|0|\{[^}]*\{1'\''b0\}\})[ \t]*;[ \t]*$/ && words[name "_reg"])
      return m name "_reg;"
  }
  return ""
}
function mutate(op, s) {
  if (op == "invert") return invert(s)
  if (op == "eq_ne") return eq_ne(s)
  if (op == "plus_minus") return plus_minus(s)
  if (op == "constant") return constant(s)
  if (op == "compare") return compare(s)
  if (op == "stuck0") return stuck(s)
  if (op == "next_default") return next_default(s)
}
'

candidates=$work/candidates.tsv
if [ ${#only_files[@]} -gt 0 ]; then
  printf '%s\n' "${only_files[@]}" | sort
else
  find rtl -name '*.v' -not -path 'rtl/lib/*' | sort
fi | while read -r file; do
  awk -v file="$file" "$mutate_awk"'
    NR == FNR { n = split($0, w, /[^A-Za-z0-9_]+/); for (i = 1; i <= n; i++) words[w[i]] = 1; next }
    /^[ \t]*always([^A-Za-z0-9_]|$)/ { in_always = 1; depth = 0; opened = 0 }
    {
      s = code($0)
      if (in_always) {
        cls = (is_if(s) || s ~ /^[ \t]*case[zx]?[ \t]*\(/ || s ~ / <= | = /) ? "control" : ""
        depth += words_in(s, "begin") - words_in(s, "end")
        if (words_in(s, "begin")) opened = 1
        if ((opened && depth <= 0) || (!opened && s ~ /;/)) in_always = 0
      } else {
        cls = (s ~ /^[ \t]*assign[^A-Za-z0-9_]/) ? "datapath" : ""
      }
      if (cls == "" || $0 ~ /\t|\$|`/) next
      ops = ""
      split("invert eq_ne plus_minus constant compare stuck0 next_default", all, " ")
      for (i = 1; i <= 7; i++) {
        m = mutate(all[i], s)
        if (m != "" && m != s) ops = ops (ops == "" ? "" : ",") all[i]
      }
      if (ops != "") print cls "\t" file "\t" FNR "\t" ops
    }
  ' "$file" "$file"
done > "$candidates"

# With DRAW_SINCE set to a commit, only lines added or changed since that commit are drawn.
if [ -n "${DRAW_SINCE:-}" ]; then
  changed=$work/changed.tsv
  cut -f2 "$candidates" | sort -u | while read -r file; do
    git diff -U0 "$DRAW_SINCE" -- "$file" |
      awk -v file="$file" '/^@@/ { split($3, r, ","); n = (r[2] == "") ? 1 : r[2]; s = substr(r[1], 2) + 0
        for (i = 0; i < n; i++) print file "\t" s + i }'
  done > "$changed"
  awk -F'\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } keep[$2 "\t" $3]' "$changed" "$candidates" > "$candidates.changed"
  mv "$candidates.changed" "$candidates"
fi

# DRAW
taken=$work/taken.txt
if [ -e "$table" ]; then grep -v '^#' "$table" | tail -n +2 | cut -f2,3 > "$taken"; else : > "$taken"; fi
last=$( (grep -v '^#' "$table" 2>/dev/null | tail -n +2 | cut -f1 | sed 's/^m//' | sort -n | tail -n 1) || true)
last=$((10#${last:-0}))
drawn=$work/drawn.tsv
: > "$drawn"
control=$((count / 2))
for cls in control datapath; do
  want=$([ $cls = control ] && echo $control || echo $((count - control)))
  offset=$([ $cls = control ] && echo 0 || echo 8192)
  grep "^$cls	" "$candidates" | grep -v -F -f <(sed 's/^/	/; s/$/	/' "$taken") |
    shuf -n "$want" --random-source=<(window $((offset + last * 64))) >> "$drawn" || true
done

# FAULTS
unit_test() {
  local f
  f=$(grep -l -x -F "$1" rtl/units/*.f rtl/*.f 2>/dev/null | grep -v -e '^rtl/rrm.f$' -e '^rtl/units/shared.f$' | head -n 1 || true)
  if [ -n "$f" ]; then echo "test-$(basename "$f" .f)"; else echo "test-top"; fi
}
if [ ! -e "$table" ]; then
  {
    echo "# Deliberate test bugs: each row is applied only to a copy of rtl/ under build/mutants/<id>/ by run.sh."
    echo "# Never apply a row to the tree itself. Rows are drawn once by draw.sh, a later draw only adds rows,"
    echo "# and a row leaves only if it does not build or its line is gone."
    printf 'id\tfile\tline\told text\tnew text\ttest\n'
  } > "$table"
fi
id=$last
while IFS=$'\t' read -r cls file line ops; do
  id=$((id + 1))
  op=$(tr ',' '\n' <<< "$ops" | shuf -n 1 --random-source=<(window $((16384 + id * 16))))
  old=$(sed -n "${line}p" "$file")
  new=$(awk -v op="$op" -v target="$line" "$mutate_awk"'
    NR == FNR { n = split($0, w, /[^A-Za-z0-9_]+/); for (i = 1; i <= n; i++) words[w[i]] = 1; next }
    FNR == target { c = code($0); m = mutate(op, c); print m substr($0, length(c) + 1) }
  ' "$file" "$file")
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$(unit_test "$file")" >> "$table"
  echo "m$(printf %02d $id) $cls $op $file:$line"
done < "$drawn"
