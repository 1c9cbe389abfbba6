#!/usr/bin/env bash
# Mutant line draw
#
# Draws RTL lines with shuf from a fixed random source and gives each the
# first fault from the operator list that applies to it. New rows are
# appended to mutants.tsv; rows are never rewritten. Usage:
#   dv/mutants/draw.sh SEED COUNT FILE...
set -euo pipefail
cd "$(dirname "$0")/../.."
seed=$1
count=$2
shift 2
table=dv/mutants/mutants.tsv

# Fixed operator list: name, pattern, replacement (sed -E, first match)
operators=(
  "eq-to-ne@==@!="
  "ne-to-eq@!=@=="
  "and-to-or@&&@||"
  "or-to-and@\\|\\|@\\&\\&"
  "lt-to-le@([^<])<([^<=])@\\1<=\\2"
  "ge-to-gt@>=@>"
  "one-to-zero@1'b1@1'b0"
  "zero-to-one@1'b0@1'b1"
  "plus-to-minus@([^+]) \\+ ([^+])@\\1 - \\2"
  "minus-to-plus@([^-]) - ([^-])@\\1 + \\2"
  "drop-invert@~([a-z_(])@\\1"
  "bitand-to-bitor@([^&])&([^&])@\\1|\\2"
)

# Pick control or data lines from the given files
candidates() {
  local kind=$1
  shift
  grep -nH -E "==|!=|&&|\|\||<|>=|1'b[01]| \+ | - |~|[^&]&[^&]" "$@" |
    grep -v -E ':\s*//|^\S+:[0-9]+:\s*(input|output|wire|reg|localparam|parameter|`)' |
    grep -v -E '<= *\{?[0-9]+' |
    if [[ $kind == control ]]; then
      grep -E 'if \(|case|valid|ready|state|grant|kill|done|pending|busy|final'
    else
      grep -v -E 'if \(|case|valid|ready|state|grant|kill|done|pending|busy|final'
    fi
}

# Map a file to the unit test that must catch its faults
unit_test() {
  local base
  base=$(basename "$1" .v)
  case $base in
    isk_rr_arb) echo test-seq ;;
    isk_ram_sp) echo test-opm ;;
    *)
      base=${base#isk_}
      echo "test-${base%%_*}"
      ;;
  esac
}

# Count the rows of the table
rows() {
  { grep -v '^#' "$table" || true; } | wc -l
}

if [[ ! -f $table ]]; then
  printf '# Deliberate test bugs: one-line RTL faults applied to a copy of the tree, never to the product\n' >"$table"
  printf '# id\tfile\tline\tclass\toperator\told text\tnew text\tcatching test\n' >>"$table"
fi

# Give a line its first applicable fault, or nothing
fault_of() {
  local old=$1 entry name pattern replacement new
  for entry in "${operators[@]}"; do
    IFS='@' read -r name pattern replacement <<<"$entry"
    new=$(sed -E "s/$pattern/$replacement/" <<<"$old")
    if [[ $new != "$old" ]]; then
      printf '%s\t%s\n' "$name" "$new"
      return
    fi
  done
}

for kind in control data; do
  next_id=$(($(rows) + 1))
  candidates "$kind" "$@" | while IFS= read -r hit; do
    old=${hit#*:}
    old=${old#*:}
    [[ -n $(fault_of "$old") ]] && printf '%s\n' "$hit"
  done | shuf -n $((count / 2)) --random-source=<(yes "$seed") |
    while IFS= read -r hit; do
      file=${hit%%:*}
      rest=${hit#*:}
      line=${rest%%:*}
      old=${rest#*:}
      IFS=$'\t' read -r name new < <(fault_of "$old")
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$kind" "$name" \
        "$(sed -E 's/^\s+//' <<<"$old")" "$(sed -E 's/^\s+//' <<<"$new")" "$(unit_test "$file")" >>"$table"
      next_id=$((next_id + 1))
    done
done
echo "draw: $table has $(rows) rows"
