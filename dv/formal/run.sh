#!/usr/bin/env bash
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
out="$(realpath -m "${1:-build/formal}")"
jobs="${FORMAL_JOBS:-$(nproc)}"
limit="${FORMAL_TIMEOUT:-300}"

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: $tool not found" >&2
    exit 1
  fi
done
if ! yosys -q -p 'help read_slang' >/dev/null 2>&1; then
  echo "formal: yosys has no read_slang front end" >&2
  exit 1
fi

mkdir -p "$out"

run_one() {
  local file="$1" task="$2" dir="$out/$1_$2" start end
  rm -rf "$dir"
  start=$(date +%s)
  (cd "$here" && timeout --kill-after=10 "$limit" sby -f -d "$dir" "$file.sby" "$task") \
    >"$out/$1_$2.log" 2>&1
  end=$(date +%s)
  echo $((end - start)) >"$out/$1_$2.seconds"
}
export -f run_one
export here out limit

grep -v '^\s*\(#\|$\)' "$here/proofs.list" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"'

# SUMMARY
failed=0
known=0
while read -r file task mark; do
  name="${file}_${task}"
  log="$out/$name.log"
  config="$out/$name/config.sby"
  seconds="$(cat "$out/$name.seconds" 2>/dev/null || echo '?')"
  mode="$(awk '$1 == "mode" { print $2 }' "$config" 2>/dev/null)"
  depth="$(awk '$1 == "depth" { print $2 }' "$config" 2>/dev/null)"
  case "$mode" in
    prove) kind="full" ;;
    bmc) kind="bounded depth ${depth:-20}" ;;
    cover) kind="cover depth ${depth:-20}" ;;
    *) kind="unknown mode" ;;
  esac
  result="$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" 2>/dev/null | tail -n 1)"
  [ -n "$result" ] || result="NO RESULT"
  if [ "$result" != "PASS" ]; then
    detail="$(grep -m 1 'failed assertion\|unreached cover\|ERROR' "$log" | sed 's/.*summary: *//')"
    # A known failure must fail on the assertion that the list names.
    if [ "${mark%%:*}" = "known" ] && [ "$result" = "FAIL" ] &&
      [[ "$detail" == *"${mark#known:}"* ]]; then
      known=$((known + 1))
      result="KNOWN FAIL"
    else
      failed=$((failed + 1))
    fi
    printf 'formal %-24s %-10s %-20s %5s s  %s\n' "$name" "$result" "$kind" "$seconds" "$detail"
  else
    printf 'formal %-24s %-10s %-20s %5s s\n' "$name" "$result" "$kind" "$seconds"
  fi
done < <(grep -v '^\s*\(#\|$\)' "$here/proofs.list")

if [ "$failed" -ne 0 ]; then
  echo "formal: $failed proof(s) failed, undecided or timed out"
  exit 1
fi
echo "formal: every proof passed ($known known failures)"
