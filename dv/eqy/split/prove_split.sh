#!/usr/bin/env bash
# Split equivalence proof
#
# Proves a module split into sub-units equal to its RTL at the commit before
# the split. BUILD_DIR/eqy-split/ID/gate holds the current RTL and gold/ the
# same RTL with the split files taken back from REV. Each @PARAMS@ in the eqy
# file becomes the slang parameter arguments given after the file, so that
# both copies elaborate at the same sizes. Only a finished proof passes.
# Usage: dv/eqy/split/prove_split.sh BUILD_DIR REV "FILE..." ID EQY_FILE [PARAM...]
set -uo pipefail
cd "$(dirname "$0")/../../.."
build=$1
rev=$2
files=$3
id=$4
proof=$5
shift 5
params="$*"
dir=$build/eqy-split/$id
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"

fail() {
  echo "eqy-split: $id FAILED ($1)"
  echo fail >"$dir/result"
  exit 1
}

# Copy the RTL of GATE_REV (or the working tree when it is empty), then put the files of REV into the gold
# copy
if [[ -n ${SPLIT_GATE_REV:-} ]]; then
  git archive "$SPLIT_GATE_REV" rtl | tar -x -C "$dir" || fail "rtl/ not in $SPLIT_GATE_REV"
  cp "$dir"/rtl/*.v "$dir"/rtl/*.vh "$dir/gate/"
  cp "$dir"/rtl/*.v "$dir"/rtl/*.vh "$dir/gold/"
  rm -rf "$dir/rtl"
else
  cp rtl/*.v rtl/*.vh "$dir/gate/" || fail "no RTL"
  cp rtl/*.v rtl/*.vh "$dir/gold/"
fi
for file in $files; do
  git show "$rev:rtl/$file" >"$dir/gold/$file" || fail "rtl/$file not in $rev"
done
[[ -f $proof ]] || fail "no proof file $proof"
sed "s/@PARAMS@/$params/g" "$proof" >"$dir/$id.eqy"

# Run the proof
begin=$(date +%s)
log=$dir/proof.log
(cd "$dir" && timeout "${EQY_SPLIT_TIMEOUT:-1800}" eqy -f -j 2 -d work "$id.eqy") >"$log" 2>&1
code=$?
[[ $code == 0 ]] && grep -q 'Successfully proved designs equivalent' "$log" ||
  fail "eqy exit $code after $(($(date +%s) - begin)) s, see $log"
echo "eqy-split: $id proved equivalent in $(($(date +%s) - begin)) s"
echo pass >"$dir/result"
