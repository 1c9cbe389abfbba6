#!/usr/bin/env bash
# Mutant line draw
#
# Draws RTL lines with shuf from a fixed random source and gives each the
# first fault from the operator list that applies to it. New rows are
# appended to mutants.tsv; rows are never rewritten. Usage:
#   dv/mutants/draw.sh SEED COUNT FILE...          COUNT rows over all files
#   dv/mutants/draw.sh --each SEED COUNT FILE...   COUNT rows from every file
#   dv/mutants/draw.sh --since REV SEED COUNT FILE...
#                                                  COUNT rows over the lines added or changed since REV
#   dv/mutants/draw.sh --chosen FILE LINE CLASS NAME NEW TEST
# A FILE written @LIST names a file that lists RTL files one per line. Half
# of each draw is control lines and half data lines; a file short of one
# class gives the other class its place. Generated files and the constant
# conditions of generate blocks are never drawn.
# --since may precede --each, and keeps every line of a file that REV lacks.
# --chosen appends one fault picked by hand (a microcode line, for example)
# with its replacement text and catching test.
set -euo pipefail
cd "$(dirname "$0")/../.."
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
control_words='if \(|case|valid|ready|state|grant|kill|done|pending|busy|final'

# Pick control or data lines from the given files
candidates() {
  local kind=$1
  shift
  grep -nH -E "==|!=|&&|\|\||<|>=|1'b[01]| \+ | - |~|[^&]&[^&]" "$@" |
    grep -v -E ':\s*//|^\S+:[0-9]+:\s*(input|output|wire|reg|localparam|parameter|`)' |
    grep -v -E '<= *\{?[0-9]+' |
    grep -v -E 'begin *: *g_' |
    if [[ -n $since ]]; then
      awk -v keep="$since_lines" 'BEGIN {while ((getline key < keep) > 0) wanted[key] = 1}
        {split($0, field, ":"); if ((field[1] ":" field[2]) in wanted) print}'
    else
      cat
    fi |
    if [[ $kind == control ]]; then
      grep -E "$control_words"
    else
      grep -v -E "$control_words"
    fi
}

# Map a file to the narrowest test that must catch its faults
unit_test() {
  local base
  base=$(basename "$1" .v)
  case $base in
    isk_rr_arb) echo test-seq ;;
    isk_ram_sp) echo test-opm ;;
    isk_mmul_long | isk_mmul_lctx | isk_mmul_lmove | isk_mmul_tacc | isk_mmul_lrow) echo test-mmul-long ;;
    isk_scal_full | isk_scal_ent | isk_scal_rng | isk_scal_mul | isk_scal_regular) echo test-scal-f ;;
    isk_top_v) echo build/top/runs/reg_access.1.log ;;
    isk_core | isk_top_f | isk_ucode_entry) echo build/top/runsf/key_errors.1.log ;;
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

# Number the next row after the highest id, since rows that do not build leave the table
next_id() {
  { grep -v '^#' "$table" || true; } | cut -f1 | tr -d M | sort -n | tail -1 | awk '{print $1 + 1}
    END {if (NR == 0) print 1}'
}

# Tell whether a row of the table already holds this line
drawn_before() {
  local old
  old=$(sed -E 's/^\s+//' <<<"$2")
  awk -F '\t' -v file="$1" -v old="$old" '$2 == file && $6 == old {found = 1} END {exit !found}' "$table"
}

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

# Append one row
add_row() {
  local file=$1 line=$2 kind=$3 name=$4 old=$5 new=$6 test=$7
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$((10#$(next_id)))" "$file" "$line" "$kind" "$name" \
    "$(sed -E 's/^\s+//' <<<"$old")" "$(sed -E 's/^\s+//' <<<"$new")" "$test" >>"$table"
}

# Draw up to COUNT lines of one class from the files, each with its fault
draw_lines() {
  local seed=$1 count=$2 kind=$3
  shift 3
  [[ $count -gt 0 ]] || return 0
  { candidates "$kind" "$@" || true; } | while IFS= read -r hit; do
    old=${hit#*:}
    old=${old#*:}
    if [[ -n $(fault_of "$old") ]] && ! drawn_before "${hit%%:*}" "$old"; then
      printf '%s\n' "$hit"
    fi
  done | shuf -n "$count" --random-source=<(yes "$seed") || true
}

# Draw COUNT rows, half control and half data, from a group of files
draw_group() {
  local seed=$1 count=$2
  shift 2
  local control data hits
  control=$(draw_lines "$seed" $(((count + 1) / 2)) control "$@" | wc -l)
  data=$(draw_lines "$seed" $((count - control)) data "$@" | wc -l)
  control=$(draw_lines "$seed" $((count - data)) control "$@" | wc -l)
  for kind in control data; do
    if [[ $kind == control ]]; then
      hits=$(draw_lines "$seed" "$control" control "$@")
    else
      hits=$(draw_lines "$seed" "$data" data "$@")
    fi
    [[ -n $hits ]] || continue
    while IFS= read -r hit; do
      file=${hit%%:*}
      rest=${hit#*:}
      line=${rest%%:*}
      old=${rest#*:}
      IFS=$'\t' read -r name new < <(fault_of "$old")
      add_row "$file" "$line" "$kind" "$name" "$old" "$new" "$(unit_test "$file")"
    done <<<"$hits"
  done
}

if [[ ! -f $table ]]; then
  printf '# Deliberate test bugs: one-line RTL faults applied to a copy of the tree, never to the product\n' >"$table"
  printf '# id\tfile\tline\tclass\toperator\told text\tnew text\tcatching test\n' >>"$table"
fi

# Hand-picked fault on one line
if [[ $1 == --chosen ]]; then
  [[ $# -eq 7 ]] || { echo "draw: --chosen takes FILE LINE CLASS NAME NEW TEST"; exit 1; }
  old=$(sed -n "$3p" "$2")
  [[ -n $old ]] || { echo "draw: $2 has no text on line $3"; exit 1; }
  add_row "$2" "$3" "$4" "$5" "$old" "$6" "$7"
  echo "draw: $table has $(rows) rows"
  exit 0
fi

since=""
since_lines=""
if [[ $1 == --since ]]; then
  since=$2
  shift 2
fi
each=0
if [[ $1 == --each ]]; then
  each=1
  shift
fi
seed=$1
count=$2
shift 2

# Expand file lists and leave out generated files
files=()
for name in "$@"; do
  if [[ $name == @* ]]; then
    while IFS= read -r listed; do
      [[ -n $listed && $listed != \#* ]] && files+=("$listed")
    done <"${name#@}"
  else
    files+=("$name")
  fi
done
drawn=()
for file in "${files[@]}"; do
  if grep -q -m 1 '^// Generated by' "$file"; then
    echo "draw: $file is generated, not drawn"
  else
    drawn+=("$file")
  fi
done

# List the lines that REV lacks as FILE:LINE, from the new side of each hunk
if [[ -n $since ]]; then
  git rev-parse --verify -q "$since^{commit}" >/dev/null || { echo "draw: $since names no commit"; exit 1; }
  since_lines=$(mktemp)
  trap 'rm -f "$since_lines"' EXIT
  git diff -U0 --no-color "$since" -- "${drawn[@]}" |
    awk '/^\+\+\+ b\// {file = substr($2, 3)}
      /^@@ / {split(substr($3, 2), range, ","); count = (range[2] == "") ? 1 : range[2]
        for (i = 0; i < count; i++) print file ":" (range[1] + i)}' >"$since_lines"
  echo "draw: $(wc -l <"$since_lines") lines added or changed since $since"
fi

if [[ $each == 1 ]]; then
  for file in "${drawn[@]}"; do
    draw_group "$seed $file" "$count" "$file"
  done
else
  draw_group "$seed" "$count" "${drawn[@]}"
fi
echo "draw: $table has $(rows) rows"
