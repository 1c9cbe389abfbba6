#!/usr/bin/env bash
# DMA split equivalence proof
#
# Proves the DMA, split into sub-units, equal to its RTL at REV. The gate copy
# in BUILD_DIR/eqy-split-dma/ID holds the RTL of GATE_REV, or the current RTL
# when GATE_REV is empty, and the gold copy the same RTL with the DMA files
# taken back from REV. Each @PARAMS@ in the eqy file becomes the slang
# parameter arguments given after the file. Only a finished proof passes.
# Usage: dv/eqy/split_dma/prove.sh BUILD_DIR REV GATE_REV "FILE..." ID EQY_FILE [PARAM...]
set -uo pipefail
cd "$(dirname "$0")/../../.."
build=$1
rev=$2
gate_rev=$3
files=$4
id=$5
proof=$6
shift 6
params="$*"
dir=$build/eqy-split-dma/$id
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"

fail() {
  echo "eqy-split-dma: $id FAILED ($1)"
  echo fail >"$dir/result"
  exit 1
}

# Copy the RTL of GATE_REV or the current RTL, then put the files of REV into the gold copy
if [[ -n $gate_rev ]]; then
  git archive "$gate_rev" rtl | tar -x -C "$dir/gate" --strip-components=1 || fail "no rtl in $gate_rev"
else
  cp rtl/*.v rtl/*.vh "$dir/gate/" || fail "no RTL"
fi
cp "$dir"/gate/*.v "$dir"/gate/*.vh "$dir/gold/"
for file in $files; do
  git show "$rev:rtl/$file" >"$dir/gold/$file" || fail "rtl/$file not in $rev"
done
[[ -f $proof ]] || fail "no proof file $proof"
sed "s/@PARAMS@/$params/g" "$proof" >"$dir/$id.eqy"

# Run the proof
echo "eqy-split-dma: $id started"
begin=$(date +%s)
log=$dir/proof.log
(cd "$dir" && timeout "${EQY_SPLIT_TIMEOUT:-1800}" eqy -f -j 2 -d work "$id.eqy") >"$log" 2>&1
code=$?
[[ $code == 0 ]] && grep -q 'Successfully proved designs equivalent' "$log" ||
  fail "eqy exit $code after $(($(date +%s) - begin)) s, see $log"
echo "eqy-split-dma: $id proved equivalent in $(($(date +%s) - begin)) s"
echo pass >"$dir/result"
