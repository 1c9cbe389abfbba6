#!/usr/bin/env bash
# Mutant runs
#
# Applies each row of mutants.tsv whose catching test is enabled to its own
# copy of the tree and runs that test there. A mutant is killed when the test
# reports a failure, its assertions fire or its cycle watchdog trips. A copy
# that does not build, or a run that times out, is not a kill.
# Usage: dv/mutants/run.sh BUILD_DIR JOBS
set -uo pipefail
cd "$(dirname "$0")/../.."
build=$1
jobs=$2
table=dv/mutants/mutants.tsv
enabled=dv/mutants/enabled.txt
report=$build/mutants/report.tsv
mkdir -p "$build/mutants"
: >"$report"

# Run one mutant in a copy of the tracked tree
run_one() {
  local id=$1 file=$2 old=$3 new=$4 test=$5
  local dir=$build/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  git ls-files -z | xargs -0 cp --parents -t "$dir"
  local line
  line=$(grep -n -F -- "$old" "$dir/$file" | head -1 | cut -d: -f1)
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
  if grep -qx "$test" "$enabled"; then
    printf '%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$old" "$new" "$test"
  fi
done | xargs -0 -n 5 -P "$jobs" bash -c 'run_one "$@"' _ | sort >>"$report"

cat "$report"
total=$(wc -l <"$report")
killed=$(grep -c $'\tkilled$' "$report" || true)
survived=$(grep -c $'\tsurvived$' "$report" || true)

# Waived survivors carry a reason in waivers.txt
waived=0
while IFS=$'\t' read -r id test result; do
  if [[ $result == survived ]] && grep -q "^$id[[:space:]]" dv/mutants/waivers.txt 2>/dev/null; then
    waived=$((waived + 1))
  fi
done <"$report"
echo "mutants: $killed killed, $survived survived ($waived waived) of $total run"
echo "$((killed + waived)) passed, $((total - killed - waived)) failed"
[[ $((total - killed - waived)) -eq 0 && $waived -le 2 ]]
