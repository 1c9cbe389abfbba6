#!/usr/bin/env bash
# Mutant runs
#
# Applies each row of mutants.tsv whose catching test is enabled to its own
# copy of the tree and runs that test there. A mutant is killed when the test
# reports a failure, its assertions fire or its cycle watchdog trips. A copy
# that does not build, or a run that times out, is not a kill. A survivor
# passes only when equivalent.txt names its proof and eqy-mutants proves it, or
# when waivers.txt gives a reason (at most two). IDs limit the run to those rows.
# Usage: dv/mutants/run.sh BUILD_DIR JOBS [ID...]
set -uo pipefail
cd "$(dirname "$0")/../.."
build=$1
jobs=$2
shift 2
only=" $* "
table=dv/mutants/mutants.tsv
enabled=dv/mutants/enabled.txt
report=$build/mutants/report.tsv
mkdir -p "$build/mutants"
: >"$report"

# Run one mutant in a copy of the tracked tree
run_one() {
  local id=$1 file=$2 drawn=$3 old=$4 new=$5 test=$6
  local dir=$build/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  git ls-files -z | xargs -0 cp --parents -t "$dir"
  # Pick the matching line nearest the drawn one, since edits above it move it
  local line
  line=$(grep -n -F -- "$old" "$dir/$file" | cut -d: -f1 |
    awk -v want="$drawn" '{d = $1 - want; if (d < 0) d = -d; if (best == "" || d < bestd) {best = $1; bestd = d}}
      END {print best}')
  if [[ -z $line ]]; then
    printf '%s\t%s\tline gone\n' "$id" "$test"
    return
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^(\s*).*/\1/')
  python3 -c 'import sys; p, n, t = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(p).read().split("\n"); lines[n - 1] = t; open(p, "w").write("\n".join(lines))' \
    "$dir/$file" "$line" "$indent$new"
  local log=$dir/run.log
  timeout 1200 make -C "$dir" --no-print-directory BUILD=build "$test" >"$log" 2>&1
  local code=$?
  local result
  result=$(grep -E '^[A-Za-z-]*:? *[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [[ $code == 124 ]]; then
    printf '%s\t%s\ttime-out (not a kill)\n' "$id" "$test"
  elif grep -q -E 'Assertion failed|watchdog|%Error: .*Assert' "$log"; then
    printf '%s\t%s\tkilled\n' "$id" "$test"
  elif [[ -z $result ]]; then
    printf '%s\t%s\tbuild error (not a kill)\n' "$id" "$test"
  elif [[ $result =~ \ 0\ failed ]] && [[ $code == 0 ]]; then
    printf '%s\t%s\tsurvived\n' "$id" "$test"
  else
    printf '%s\t%s\tkilled\n' "$id" "$test"
  fi
}
export -f run_one
export build

# Select the rows whose unit test is enabled
grep -v '^#' "$table" | while IFS=$'\t' read -r id file line kind op old new test; do
  if grep -qx "$test" "$enabled" && [[ $only == "  " || $only == *" $id "* ]]; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort >>"$report"

# Survivors pass only when proved equivalent or waived
equivalent=dv/mutants/equivalent.txt
waivers=dv/mutants/waivers.txt
listed() {
  grep -v '^#' "$2" 2>/dev/null | cut -f1 | grep -qx "$1"
}
proofs=0
while IFS=$'\t' read -r id test result; do
  [[ $result == survived ]] && listed "$id" "$equivalent" && proofs=1
done <"$report"
if [[ $proofs == 1 ]]; then
  echo "mutants: running the equivalence proofs, log in $build/mutants/eqy.log"
  make --no-print-directory BUILD="$build" eqy-mutants >"$build/mutants/eqy.log" 2>&1
  grep -E '^(M[0-9]+:|[0-9]+ passed)' "$build/mutants/eqy.log"
fi

# Final table: id, catching test, result
total=0 killed=0 proved=0 waived=0 failed=0
printf '%s\t%s\t%s\n' id test result
while IFS=$'\t' read -r id test result; do
  total=$((total + 1))
  if [[ $result == killed ]]; then
    killed=$((killed + 1))
  elif [[ $result == survived ]] && listed "$id" "$equivalent" &&
    [[ $(cat "$build/eqy/$id/result" 2>/dev/null) == pass ]]; then
    proved=$((proved + 1))
    result="survived, proved equivalent by $(awk -F '\t' -v id="$id" '$1 == id {print $2}' "$equivalent")"
  elif [[ $result == survived ]] && listed "$id" "$equivalent"; then
    failed=$((failed + 1))
    result="survived, equivalence proof failed (see $build/eqy/$id)"
  elif [[ $result == survived ]] && listed "$id" "$waivers"; then
    waived=$((waived + 1))
    result="survived, waived"
  else
    failed=$((failed + 1))
  fi
  printf '%s\t%s\t%s\n' "$id" "$test" "$result"
done <"$report"
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $failed failed of $total run"
if [[ $waived -gt 2 ]]; then
  echo "mutants: $waived waivers, at most two are allowed"
  failed=$((failed + waived))
  waived=0
fi
echo "$((killed + proved + waived)) passed, $failed failed"
[[ $failed -eq 0 ]]
