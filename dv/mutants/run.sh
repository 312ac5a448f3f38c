#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
results=build/mutants/results.tsv
equivalent=dv/mutants/equivalent.tsv
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-1800}
jobs=${MUTANT_JOBS:-$(nproc)}

# COMMITTED ROWS
# A change's rows are drawn and committed in a commit of their own before any of them runs,
# so a row runs only as the commit HEAD holds it. A row that HEAD lacks or holds otherwise is
# refused, and then no row runs and the run fails.
if ! git rev-parse --verify -q HEAD > /dev/null 2>&1; then
  echo "run.sh: no git repository with a commit here, so the committed table cannot be read; no row runs" >&2
  exit 1
fi
if ! committed=$(git show "HEAD:./$table" 2> /dev/null) || [ -z "$committed" ]; then
  echo "run.sh: git show HEAD:$table gives no table; rows run only once they are committed, so no row runs" >&2
  exit 1
fi
committed=$(grep -v '^#' <<< "$committed")

# Rows of the table selected by the ids given, all rows without ids
selected() {
  grep -v '^#' "$table" | tail -n +2 | while IFS= read -r row; do
    [ -n "$row" ] || continue
    id=${row%%$'\t'*}
    [ $# -eq 0 ] || [[ " $* " == *" $id "* ]] || continue
    printf '%s\n' "$row"
  done
}

refused=0
while IFS= read -r row; do
  grep -q -x -F -e "$row" <<< "$committed" && continue
  id=${row%%$'\t'*}
  if cut -f1 <<< "$committed" | grep -q -x -F -e "$id"; then
    echo "run.sh: row $id differs from its row in HEAD:$table, refused" >&2
  else
    echo "run.sh: row $id is not in HEAD:$table, refused" >&2
  fi
  refused=$((refused + 1))
done < <(selected "$@")
if [ "$refused" -gt 0 ]; then
  echo "run.sh: $refused rows refused and none run; commit the table's rows in a commit of their own first" >&2
  exit 1
fi

mkdir -p build/mutants
: > "$results"

# Every copy shares the main tree's compiler cache.
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}

listed() { [ -e "$1" ] && grep -v '^#' "$1" | cut -f1 | grep -q -x -F "$2"; }

# The build step takes the files that the test needs. A suite run in groups lists its
# groups, so their own prerequisites are taken instead of running them here.
build_targets() {
  make -C "$1" BUILD=build -pq "$2" < /dev/null 2> /dev/null | awk -v test="$2" '
    /^[^#\t ][^:=]*:([^=]|$)/ { name = $1; sub(/:$/, "", name); $1 = ""; if (!(name in rules)) rules[name] = $0 }
    END {
      count = split(rules[test], prereqs, " ")
      for (i = 1; i <= count; i++) {
        if (prereqs[i] !~ /^test-/) files[prereqs[i]] = 1
        else for (j = split(rules[prereqs[i]], group, " "); j > 0; j--) files[group[j]] = 1
      }
      for (name in files) printf "%s ", name
    }'
}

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
    prereqs=$(build_targets "$dir" "$test")
    : > "$log"
    # Rows run side by side, so each build takes one job. The groups of a suite run in parallel.
    if [ -n "${prereqs// /}" ] &&
      ! timeout "$MUTANT_TIMEOUT" make -C "$dir" BUILD=build JOBS=1 $prereqs < /dev/null > "$log" 2>&1; then
      status="build error"
    else
      timeout "$MUTANT_TIMEOUT" make -C "$dir" -j"$jobs" BUILD=build "$test" < /dev/null >> "$log" 2>&1
      # A failing test, assertion or cycle watchdog kills the row. A wall-clock time-out does not.
      case $? in
        0) status=survived ;;
        124) status="timed out" ;;
        *) status=killed ;;
      esac
    fi
  fi

  # A survivor listed in equivalent.tsv counts only once the proof passes again.
  if [ "$status" = survived ] && listed "$equivalent" "$id" &&
    dv/mutants/prove.sh "$id" > "build/mutants/$id.prove.log" 2>&1; then
    status=equivalent
  fi
  printf '%s\t%s\t%s\t%s:%s\n' "$id" "$status" "$test" "$file" "$line"
}
export -f run_row build_targets listed
export root equivalent jobs

# ROWS
# The longest rows start first: those that run a whole top-level suite, then those whose
# survivor goes on to an equivalence proof, which can take minutes.
rows() {
  selected "$@" | while IFS=$'\t' read -r id file line old new test; do
    rank=2
    listed "$equivalent" "$id" && rank=1
    case $test in test-top*) rank=0 ;; esac
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$rank" "$id" "$file" "$line" "$old" "$new" "$test"
  done | sort -s -t $'\t' -k1,1n | cut -f2- |
    while IFS=$'\t' read -r id file line old new test; do
      printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
    done
}
rows "$@" | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$@"' _ | tee "$results"
grep -P '\tequivalent\t' "$results" || true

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
