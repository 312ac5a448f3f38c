#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
results=build/mutants/results.tsv
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-1800}
jobs=${MUTANT_JOBS:-$(nproc)}
mkdir -p build/mutants
: > "$results"

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=build/mutants/$id
  local log=$dir.log
  local status prereqs
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  for entry in * .[!.]*; do
    case $entry in rtl | build | .git) continue ;; esac
    [ -e "$entry" ] && ln -s "$root/$entry" "$dir/$entry"
  done

  if [ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]; then
    status="line gone"
  else
    NEW_TEXT=$new awk -v n="$line" 'FNR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
      "$dir/$file" > "$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"
    prereqs=$(make -C "$dir" BUILD=build -pq "$test" < /dev/null 2> /dev/null |
      awk -v t="$test:" '$1 == t { $1 = ""; print; exit }')
    : > "$log"
    if [ -n "$prereqs" ] &&
      ! timeout "$MUTANT_TIMEOUT" make -C "$dir" BUILD=build $prereqs < /dev/null > "$log" 2>&1; then
      status="build error"
    else
      timeout "$MUTANT_TIMEOUT" make -C "$dir" BUILD=build "$test" < /dev/null >> "$log" 2>&1
      # A failing test, assertion or cycle watchdog kills the row. A wall-clock time-out does not.
      case $? in
        0) status=survived ;;
        124) status="timed out" ;;
        *) status=killed ;;
      esac
    fi
  fi
  printf '%s\t%s\t%s\t%s:%s\n' "$id" "$status" "$test" "$file" "$line"
}
export -f run_row
export root

grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id file line old new test; do
  [ $# -eq 0 ] || [[ " $* " == *" $id "* ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$@"' _ | tee "$results"

# EQUIVALENCE PROOFS
# A survivor listed in equivalent.tsv counts only once the proof passes again.
listed() { [ -e "$1" ] && grep -v '^#' "$1" | cut -f1 | grep -q -x -F "$2"; }
equivalent=dv/mutants/equivalent.tsv
if [ -e "$equivalent" ]; then
  while IFS=$'\t' read -r id status rest; do
    if [ "$status" = survived ] && listed "$equivalent" "$id"; then
      if dv/mutants/prove.sh "$id" > "build/mutants/$id.prove.log" 2>&1; then
        status=equivalent
      fi
    fi
    printf '%s\t%s\t%s\n' "$id" "$status" "$rest"
  done < "$results" > "$results.proved"
  mv "$results.proved" "$results"
  grep -P '\tequivalent\t' "$results" || true
fi

# SUMMARY
# Every survivor needs a waiver with a reason, and at most two rows may be waived.
killed=$(cut -f2 "$results" | grep -c -x killed)
survived=0
unwaived=0
while IFS=$'\t' read -r id status _; do
  [ "$status" = survived ] || continue
  survived=$((survived + 1))
  listed "$waivers" "$id" || unwaived=$((unwaived + 1))
done < "$results"
waiver_count=0
[ -e "$waivers" ] && waiver_count=$(grep -v '^#' "$waivers" | grep -c .)
timed_out=$(cut -f2 "$results" | grep -c -x "timed out")
proved=$(cut -f2 "$results" | grep -c -x equivalent)
other=$(($(wc -l < "$results") - killed - survived - timed_out - proved))
echo "$killed killed, $proved proved equivalent, $survived survived ($unwaived without a waiver, $waiver_count waived), $timed_out timed out, $other not run (build error or line gone)"
[ "$unwaived" -eq 0 ] && [ "$waiver_count" -le 2 ] && [ "$timed_out" -eq 0 ]
