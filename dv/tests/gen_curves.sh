#!/bin/bash
# Generate dv/tests/cases/curves_em.txt
#
# Each curve runs in its own gp process with its own seed, three at a time, so a curve's values depend
# only on SEED, its line below and the PARI/GP release. Run from the repository root:
#   dv/tests/gen_curves.sh [SEED]
# A curve whose search does not finish within CURVE_TIMEOUT seconds is left out and named in the header.
# ONLY="e192 m192" searches those curves alone and keeps the other lines of the existing file.
set -euo pipefail

SEED=${1:-1}
CURVE_TIMEOUT=${CURVE_TIMEOUT:-1800}
JOBS=${JOBS:-3}
ONLY=${ONLY:-}
OUT=dv/tests/cases/curves_em.txt
WORK=${BUILD:-build}/curves
LIBRARY=dv/tests/gen_curves.gp
P25519='2^255 - 19'

# name, form, then either "random bits modulus residue" or "prime expression"; longest searches first
CURVES=(
  "e521 E random 521 4 1"
  "m521 M random 521 1 0"
  "e384 E random 384 4 1"
  "m384 M random 384 1 0"
  "e256 E random 256 4 1"
  "m256 M random 256 1 0"
  "e255 E prime $P25519"
  "e255b E random 255 8 5"
  "e255q E random 255 8 1"
  "m255 M prime $P25519"
  "e224 E random 224 4 1"
  "m224 M random 224 1 0"
  "e192 E random 192 4 1"
  "m192 M random 192 1 0"
)

command -v gp > /dev/null || { echo "gen_curves: gp not found (apt-get install pari-gp)"; exit 1; }
rm -rf "$WORK"; mkdir -p "$WORK"

# Run one curve search, its seed being SEED times 1000 plus its place in the list
run_curve() {
  local index=$1 name form kind rest seed call
  read -r name form kind rest <<< "${CURVES[$index]}"
  seed=$(( SEED * 1000 + index ))
  if [ -n "$ONLY" ] && ! [[ " $ONLY " == *" $name "* ]]; then
    grep "^$name " "$OUT" > "$WORK/$name.out" 2> /dev/null || { rm -f "$WORK/$name.out"; touch "$WORK/$name.skipped"; }
    return
  fi
  if [ "$kind" = random ]; then
    set -- $rest
    call="search_random(\"$name\", \"$form\", $1, $2, $3, $seed)"
  else
    call="search(\"$name\", \"$form\", $rest, $seed)"
  fi
  echo "gen_curves: $name started, seed $seed"
  if printf 'read("%s");\n%s;\n' "$LIBRARY" "$call" \
      | timeout "$CURVE_TIMEOUT" gp -q -D parisize=512M > "$WORK/$name.out" 2> "$WORK/$name.err" \
      && grep -q "^$name " "$WORK/$name.out"; then
    echo "gen_curves: $name done, $(sed -n 's/^# [^:]*: //p' "$WORK/$name.out")"
  else
    echo "gen_curves: $name not found within $CURVE_TIMEOUT s or failed a check"
    cat "$WORK/$name.err" "$WORK/$name.out" | grep -v '^$' | tail -3 || true
    rm -f "$WORK/$name.out"
  fi
}
export -f run_curve
export SEED CURVE_TIMEOUT LIBRARY WORK ONLY OUT
export CURVES_TEXT=$(printf '%s\n' "${CURVES[@]}")

# Search the random curves
seq 0 $(( ${#CURVES[@]} - 1 )) | xargs -P "$JOBS" -I{} bash -c \
  'mapfile -t CURVES <<< "$CURVES_TEXT"; run_curve {}'

# Check the named curves
printf 'read("%s");\nnamed();\n' "$LIBRARY" | gp -q -D parisize=512M > "$WORK/named.out"
test "$(grep -c '^[a-z]' "$WORK/named.out")" -eq 3 || { echo "gen_curves: named curves failed"; exit 1; }

missing=()
skipped=()
for line in "${CURVES[@]}"; do
  name=${line%% *}
  if [ -f "$WORK/$name.skipped" ]; then skipped+=("$name"); elif ! [ -f "$WORK/$name.out" ]; then missing+=("$name"); fi
done

{
  cat <<HEADER
# Edwards and Montgomery test curves, written by dv/tests/gen_curves.sh (PARI/GP $(gp --version-short))
# with seed $SEED. Rerun "dv/tests/gen_curves.sh $SEED" from the repository root rather than editing
# this file.
#
# One curve per line: name, form, p, c, Gx, Gy, n, h and t. Values are hex, most significant digit first.
# Form E is -x^2 + y^2 = 1 + d x^2 y^2 with c = d and G = (Gx, Gy). Form M is v^2 = u^3 + A u^2 + u
# with c = A and G = (Gu, Gv). The curve has h n points, n is prime and G has order n. For M, t is
# the order 2 p + 2 - h n of the quadratic twist, and n^2 > 16 p. For E, t is "-".
#
# The generator counted the points with SEA on the isomorphic short Weierstrass curve and checked the
# primality of p and n, the curve equation at G, n G at the neutral element (in Edwards coordinates for
# E), that G maps to a point of order n, and for M the twist order on four random twist points.
#
# edwards25519 (RFC 8032), curve25519 and curve448 (RFC 7748) are the named curves with their
# published values. e255 has p = 2^255 - 19 and a random d, and e255b a random p = 5 mod 8, so both
# are EdDSA contexts. e255q has p = 1 mod 8 and is not one. The other names give the bits of p.
HEADER
  if [ ${#missing[@]} -ne 0 ]; then
    echo "#"
    echo "# Not found within $CURVE_TIMEOUT s of search each: ${missing[*]}."
  fi
  if [ ${#skipped[@]} -ne 0 ]; then
    echo "#"
    echo "# Not searched yet: ${skipped[*]}."
  fi
  grep '^[a-z]' "$WORK/named.out"
  for line in "${CURVES[@]}"; do
    name=${line%% *}
    test -f "$WORK/$name.out" && grep "^$name " "$WORK/$name.out"
  done
} > "$OUT.tmp"
mv "$OUT.tmp" "$OUT"
echo "gen_curves: wrote $OUT, $(grep -c '^[a-z]' "$OUT") curves"
