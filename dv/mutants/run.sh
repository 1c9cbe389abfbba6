#!/usr/bin/env bash
# Mutant runs
#
# Applies each row of mutants.tsv whose catching test is enabled to its own
# copy of the tree and runs that test there. A catching test is a make target
# (test-key) or one top-level run (build/top/runsf/sign_redraw.1.log). A
# mutant is killed when the test reports a failure, its assertions fire or its
# cycle watchdog trips. A copy that does not build, or a run that times out,
# is not a kill. A survivor passes only when equivalent.txt names its proof
# and eqy-mutants proves it, or when waivers.txt gives a reason (at most two).
# A survivor that dv/known_failures.txt lists as a mutant is reported as a
# known issue and does not fail the run. A row with no result, because its
# run did not start or did not finish, fails.
# IDs limit the run to those rows, started in the order given.
# Usage: dv/mutants/run.sh BUILD_DIR JOBS [ID...]
#        dv/mutants/run.sh --list                 enabled rows, as ID:TEST
#        dv/mutants/run.sh --row BUILD_DIR ID     one row, into BUILD_DIR/mutants/rows
#        dv/mutants/run.sh --report BUILD_DIR [--proved] ID...
#                                                 the table of rows already run; --proved
#                                                 takes the eqy-mutants results already in
#                                                 BUILD_DIR/eqy instead of running it again
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
enabled=dv/mutants/enabled.txt
mode=all
case ${1:-} in
  --list | --row | --report)
    mode=${1#--}
    shift
    ;;
esac
if [[ $mode != list ]]; then
  build=$1
  shift
  mkdir -p "$build/mutants/rows"
  build=$(cd "$build" && pwd)
  report=$build/mutants/report.tsv
fi
reuse_proofs=0
if [[ $mode == report && ${1:-} == --proved ]]; then
  reuse_proofs=1
  shift
fi
if [[ $mode == all ]]; then
  jobs=$1
  shift
fi
only=" $* "

# Judge a unit test from its make log and exit code
judge_unit() {
  local log=$1 code=$2 result
  result=$(grep -E '^[A-Za-z-]*:? *[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [[ $code == 124 ]]; then
    echo "time-out (not a kill)"
  elif grep -q -E 'Assertion failed|watchdog|%Error: .*Assert' "$log"; then
    echo killed
  elif [[ -z $result ]]; then
    echo "build error (not a kill)"
  elif [[ $result =~ \ 0\ failed ]] && [[ $code == 0 ]]; then
    echo survived
  else
    echo killed
  fi
}

# Judge one top-level run from its result file and run log
judge_top() {
  local dir=$1 run=$2 code=$3
  local result=$dir/${run%.log}.result log=$dir/$run
  if [[ $code == 124 ]]; then
    echo "time-out (not a kill)"
  elif [[ ! -f $result ]]; then
    echo "build error (not a kill)"
  elif grep -qx PASS "$result"; then
    echo survived
  elif grep -q -E 'Assertion failed|%Error: .*Assert|hang: cycle limit|^\[[0-9]+\] ERROR' "$log" ||
    grep -q -E '^(test failed: )?0 passed, 1 failed|^core check: [0-9]+ results compared, [1-9]' "$log"; then
    echo killed
  else
    echo "no verdict, a crash or a wall-clock limit (not a kill)"
  fi
}

# Run one mutant in a copy of the tracked tree, and keep its result line in its row file
run_one() {
  local id=$1 row
  echo "mutants: $id started"
  row=$(run_row "$@")
  printf '%s\n' "$row" >"$build/mutants/rows/$id.tsv"

  # Drop the copy's objects and simulators to bound the disk the table takes, keeping its logs
  find "$build/mutants/$id/build" -type f ! -name '*.log' ! -name '*.result' -delete 2>/dev/null
  printf 'mutants: %s\n' "${row//$'\t'/ }"
}

run_row() {
  local id=$1 file=$2 drawn=$3 old=$4 new=$5 test=$6
  local dir=$build/mutants/$id
  local begin
  begin=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir"
  git ls-files -z | xargs -0 cp --parents -t "$dir"
  # Pick the matching line nearest the drawn one, since edits above it move it
  local line
  line=$(grep -n -F -- "$old" "$dir/$file" | cut -d: -f1 |
    awk -v want="$drawn" '{d = $1 - want; if (d < 0) d = -d; if (best == "" || d < bestd) {best = $1; bestd = d}}
      END {print best}')
  if [[ -z $line ]]; then
    printf '%s\t%s\tline gone\t0\n' "$id" "$test"
    return
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed -E 's/^(\s*).*/\1/')
  python3 -c 'import sys; p, n, t = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(p).read().split("\n"); lines[n - 1] = t; open(p, "w").write("\n".join(lines))' \
    "$dir/$file" "$line" "$indent$new"
  local log=$dir/run.log code verdict

  # Elaborate both builds in slang, as make lint does, so that a copy the project's front end rejects
  # counts as a build error
  if [[ $file == rtl/*.v ]]; then
    local top
    for top in v f; do
      if ! (cd "$dir" && slang -q -f "rtl/isk_$top.f" --top "isk_top_$top") >>"$dir/slang.log" 2>&1; then
        printf '%s\t%s\tbuild error in slang (not a kill)\t%s\n' "$id" "$test" $(($(date +%s) - begin))
        return
      fi
    done
  fi

  # Assemble the ROM and entry table again when the fault is in the microcode
  if [[ $file == rtl/ucode/* ]]; then
    if ! make -C "$dir" --no-print-directory POOL_PHASES= ucode >"$dir/ucode.log" 2>&1; then
      printf '%s\t%s\tbuild error (not a kill)\t%s\n' "$id" "$test" $(($(date +%s) - begin))
      return
    fi
  fi

  if [[ $test == build/top/* ]]; then
    mkdir -p "$dir/$(dirname "$test")"
    # Build the simulator under a lock, since only one whole-top compile may run at a time
    local sim=sim
    [[ $test == build/top/runsf/* || $test == build/top/longf/* ]] && sim=simf

    # Beside the product's top-level test, wait until its simulator is built or the test has ended, so that
    # the copy finds the files its fault leaves unchanged in the compiler cache
    if [[ -n ${MUTANT_WAIT_SIM:-} ]]; then
      local waited=0
      until [[ -e $MUTANT_WAIT_SIM ]] || grep -q '^exit ' "${MUTANT_WAIT_LOG:-/dev/null}" 2>/dev/null ||
        ((waited >= 3600)); do
        sleep 10
        waited=$((waited + 10))
      done
    fi
    (
      flock 9
      timeout 1800 make -C "$dir" --no-print-directory BUILD=build POOL_PHASES= CCACHE_DIR="$build/ccache" SEQ_COMPILE_LOCK="$build/seq-compile.lock" \
        TOP_COMPILE_LOCK="$build/top/compile.lock" "build/top/$sim/Vtb"
    ) 9>"$build/mutants/top.lock" >"$log" 2>&1
    code=$?
    if [[ $code == 0 ]]; then
      timeout 1500 make -C "$dir" --no-print-directory BUILD=build POOL_PHASES= CCACHE_DIR="$build/ccache" SEQ_COMPILE_LOCK="$build/seq-compile.lock" TOP_TIMEOUT=1200 "$test" \
        >>"$log" 2>&1
      code=$?
      verdict=$(judge_top "$dir" "$test" "$code")
    elif [[ $code == 124 ]]; then
      verdict="time-out (not a kill)"
    else
      verdict="build error (not a kill)"
    fi
  else
    # Each build of the DMA test takes under 400,000 cycles, so a hang trips its watchdog at two million
    timeout 1200 make -C "$dir" --no-print-directory BUILD=build POOL_PHASES= CCACHE_DIR="$build/ccache" SEQ_COMPILE_LOCK="$build/seq-compile.lock" \
      DMA_ARGS=+cycle_limit=2000000 "$test" >"$log" 2>&1
    code=$?
    verdict=$(judge_unit "$log" "$code")
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$verdict" $(($(date +%s) - begin))
}
export -f run_one run_row judge_unit judge_top
export build

# Select the rows whose catching test is enabled, in the order of the given IDs or else of the table; a
# top-level run is enabled by its folder
rows() {
  if [[ $only == "  " ]]; then
    grep -v '^#' "$table"
  else
    for id in $only; do
      awk -F '\t' -v id="$id" '$1 == id' "$table"
    done
  fi
}
selected() {
  rows | while IFS=$'\t' read -r id file line kind op old new test; do
    key=$test
    [[ $test == build/top/* ]] && key=${test%/*}/
    if grep -qxF "$key" "$enabled"; then
      printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
    fi
  done
}

case $mode in
  list)
    selected | cut -f1,6 | tr '\t' :
    exit 0
    ;;
  row)
    [[ $# == 1 ]] || { echo "mutants: --row takes one ID"; exit 1; }
    found=$(selected)
    [[ -n $found ]] || { echo "mutants: $1 is not an enabled row"; exit 1; }
    IFS=$'\t' read -r id file line old new test <<<"$found"
    rm -f "$build/mutants/rows/$id.tsv"
    run_one "$id" "$file" "$line" "$old" "$new" "$test"
    exit 0
    ;;
esac

begin=$(date +%s)
if [[ $mode == all ]]; then
  selected | while IFS=$'\t' read -r id rest; do rm -f "$build/mutants/rows/$id.tsv"; done
  selected | tr '\t\n' '\0\0' | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _
fi

# Collect the row files; a selected row without one has no result
: >"$report"
while IFS=$'\t' read -r id rest; do
  if [[ -s $build/mutants/rows/$id.tsv ]]; then
    cat "$build/mutants/rows/$id.tsv" >>"$report"
  else
    printf '%s\t%s\tno result, the run did not start or finish\t0\n' "$id" "${rest##*$'\t'}" >>"$report"
  fi
done < <(selected)
sort -V -o "$report" "$report"

# Survivors pass only when proved equivalent or waived
equivalent=dv/mutants/equivalent.txt
waivers=dv/mutants/waivers.txt
listed() {
  grep -v '^#' "$2" 2>/dev/null | cut -f1 | grep -qx "$1"
}
proofs=0
while IFS=$'\t' read -r id test result seconds; do
  [[ $result == survived ]] && listed "$id" "$equivalent" && proofs=1
done <"$report"
if [[ $proofs == 1 && $reuse_proofs == 1 ]]; then
  echo "mutants: taking the equivalence proofs of make formal from $build/eqy"
elif [[ $proofs == 1 ]]; then
  echo "mutants: running the equivalence proofs, log in $build/mutants/eqy.log"
  make --no-print-directory BUILD="$build" eqy-mutants >"$build/mutants/eqy.log" 2>&1
  grep -E '^(M[0-9]+:|[0-9]+ passed)' "$build/mutants/eqy.log"
fi

# Final table: id, catching test, seconds, result
total=0 killed=0 proved=0 waived=0 known=0 failed=0
printf '%s\t%s\t%s\t%s\n' id test seconds result
while IFS=$'\t' read -r id test result seconds; do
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
  elif [[ $result == survived ]] && awk -v r="$id" '$1 == "mutant" && $2 == r {found = 1} END {exit !found}' dv/known_failures.txt; then
    known=$((known + 1))
    result="survived, known issue in dv/known_failures.txt"
  else
    failed=$((failed + 1))
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$seconds" "$result"
done <"$report"
took=""
[[ $mode == all ]] && took=" in $(($(date +%s) - begin)) s"
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $known known issues, $failed failed of" \
  "$total run$took"
if [[ $waived -gt 2 ]]; then
  echo "mutants: $waived waivers, at most two are allowed"
  failed=$((failed + waived))
  waived=0
fi
echo "$((killed + proved + waived)) passed, $failed failed"
[[ $failed -eq 0 ]]
