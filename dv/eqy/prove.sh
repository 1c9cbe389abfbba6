#!/usr/bin/env bash
# Mutant equivalence proof
#
# Applies one row of the mutant table to a copy of the RTL and proves the
# original equivalent to the copy with the proof named for the row in
# dv/mutants/equivalent.txt: an eqy file (gold against gate), an sby file
# (a miter of both from reset) or a Yosys script that compares both through
# equivalence cells. The proof runs in BUILD_DIR/eqy/ID, where
# gold/ holds the original and gate/ the mutant. Only a finished proof passes.
# Usage: dv/eqy/prove.sh BUILD_DIR ID
set -uo pipefail
cd "$(dirname "$0")/../.."
build=$1
id=$2
dir=$build/eqy/$id
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"

fail() {
  echo "$id: FAILED ($1)"
  echo fail >"$dir/result"
  exit 1
}

# Find the row and its proof
row=$(awk -F '\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[[ -n $row ]] || fail "no row in mutants.tsv"
IFS=$'\t' read -r _ file drawn _ _ old new _ <<<"$row"
proof=$(awk -F '\t' -v id="$id" '$1 == id {print $2}' dv/mutants/equivalent.txt)
[[ -n $proof && -f $proof ]] || fail "no proof listed in equivalent.txt"

# Original and mutant copies of the RTL
for side in gold gate; do
  cp rtl/*.v rtl/*.vh "$dir/$side/"
done
gate=$dir/gate/$(basename "$file")
line=$(grep -n -F -- "$old" "$gate" | cut -d: -f1 |
  awk -v want="$drawn" '{d = $1 - want; if (d < 0) d = -d; if (best == "" || d < bestd) {best = $1; bestd = d}}
    END {print best}')
[[ -n $line ]] || fail "line gone"
indent=$(sed -n "${line}p" "$gate" | sed -E 's/^(\s*).*/\1/')
python3 -c 'import sys; p, n, t = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(p).read().split("\n"); lines[n - 1] = t; open(p, "w").write("\n".join(lines))' \
  "$gate" "$line" "$indent$new"
cmp -s "$gate" "$dir/gold/$(basename "$file")" && fail "mutant equals the original"

# Run the proof
cp "$proof" "$dir/"
name=$(basename "$proof")
log=$dir/proof.log
case $name in
  *.eqy)
    (cd "$dir" && timeout 900 eqy -f -j 2 -d work "$name") >"$log" 2>&1
    code=$?
    [[ $code == 0 ]] && grep -q 'Successfully proved designs equivalent' "$log" ||
      fail "eqy exit $code, see $log"
    ;;
  *.sby)
    # the gate copy's module takes a _gate suffix
    mod=$(basename "$file" .v)
    sed -E "s/^module $mod\b/module ${mod}_gate/" "$gate" >"$dir/gate/${mod}_gate.v"
    cp "$(dirname "$proof")"/*.sv "$dir/"
    (cd "$dir" && timeout 900 sby -f -d work "$name") >"$log" 2>&1
    code=$?
    [[ $code == 0 ]] && grep -q '^PASS' "$dir/work/status" ||
      fail "sby exit $code ($(cat "$dir/work/status" 2>/dev/null || echo no status)), see $log"
    ;;
  *.ys)
    # a Yosys script that ends in equiv_status -assert, with the names it leaves unmatched
    [[ -f ${proof%.ys}.names ]] && cp "${proof%.ys}.names" "$dir/"
    (cd "$dir" && timeout 900 yosys -q -l proof.log "$name") >"$dir/yosys.out" 2>&1
    code=$?
    [[ $code == 0 ]] && grep -q 'equiv_status -assert' "$dir/$name" && grep -q 'Equivalence successfully proven' "$log" ||
      fail "yosys exit $code, see $log"
    ;;
  *) fail "unknown proof type $name" ;;
esac
echo "$id: proved equivalent by $proof"
echo pass >"$dir/result"
