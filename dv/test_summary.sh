#!/usr/bin/env bash
# Test result totals
set -u
logs=$1
shift
if [[ $# -eq 0 ]]; then
  echo "summary: no tests named"
  echo "0 passed, 1 failed"
  exit 1
fi
known=$(dirname "$0")/known_failures.txt
total_pass=0
total_fail=0
status=0

for test in "$@"; do
  log=$logs/$test.log
  line=$(grep -E '^[A-Za-z-]*:? *[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -1)
  code=$(sed -n 's/^exit \([0-9]*\)$/\1/p' "$log" 2>/dev/null | tail -1)
  if [[ -z $line || -z $code ]]; then
    pass=0
    fail=1
    echo "summary: $test produced no result line"
  else
    pass=$(sed -E 's/^[^0-9]*([0-9]+) passed.*/\1/' <<<"$line")
    fail=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$line")
    if [[ $code != 0 && $fail == 0 ]]; then
      fail=1
      echo "summary: $test exited with $code"
    fi
  fi

  # report known failures without failing the run
  if [[ $fail != 0 ]] && awk -v t="$test" '$1 == "target" && $2 == t {found = 1} END {exit !found}' "$known" 2>/dev/null; then
    echo "summary: $test: $pass passed, $fail failed (known issue)"
  elif [[ $fail != 0 ]]; then
    echo "summary: $test: $pass passed, $fail failed"
    tail -20 "$log"
    status=1
  else
    echo "summary: $test: $pass passed, 0 failed"
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
done

echo "$total_pass passed, $total_fail failed"
exit $status
