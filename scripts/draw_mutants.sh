#!/usr/bin/env bash
# Draw one-line RTL faults for the named units and append them to dv/mutants.tsv.
# Usage: scripts/draw_mutants.sh COUNT UNIT...
set -euo pipefail
cd "$(dirname "$0")/.."

count=$1
shift
table=dv/mutants.tsv
defs=rtl/include/zl2_defs.vh

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is applied only to a copy of the repository (build/mutants/<id>/) by scripts/run_mutants.py, never to the product."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\n'
  } >"$table"
fi

# Fault operators: name, then a sed expression applied to the whole line
operators=(
  "invert-if|s/\bif \((.*)\) begin$/if (!(\1)) begin/"
  "eq-to-ne|s/ == / != /"
  "ne-to-eq|s/ != / == /"
  "land-to-lor|s/ && / || /"
  "lor-to-land|s/ \|\| / \&\& /"
  "and-to-or|s/ & / | /"
  "or-to-and|s/ \| / \& /"
  "plus-one-to-zero|s/\+ ([0-9]+'[bd])?1([^0-9]|$)/+ \10\2/"
  "minus-one-to-zero|s/- ([0-9]+'[bd])?1([^0-9]|$)/- \10\2/"
  "lt-to-le|s/ < / <= /"
  "gt-to-ge|s/ > / >= /"
  "zero-to-one|s/1'b0/1'b1/"
  "one-to-zero|s/1'b1/1'b0/"
  "drop-not|s/!([^=])/\1/"
  "drop-reset|s/^[a-z_0-9]+_reg(\[[^]]*\])? <= ([0-9]*'[bdh][0-9a-fA-F_]+|\{[^;]*\}|[A-Z_0-9]+|'0);$//"
)

# Logic lines of a file as file:line:text, leading blanks removed
logic_lines() {
  grep -nE '=|\b(if|case) \(' "$1" |
    grep -vE '^[0-9]+:\s*(//|localparam|parameter|input|output|for \(|integer|genvar)' |
    sed -E "s|^([0-9]+):\s*|$1:\1:|"
}

is_control() {
  grep -qE '\b(if|case) \(|==|!=| < | > | >= |\?|_next = |state|(valid|ready|grant|accept|full|empty|busy|done|hit)[a-z_]* (=|<=) '
}

# A constant of the same family (shared prefix up to the last underscore)
# declared in the file or in the definitions it includes
swap_constant() {
  local file=$1 text=$2 name prefix other
  local -a sources=("$file")
  if grep -q 'include "zl2_defs.vh"' "$file"; then sources+=("$defs"); fi
  for name in $(grep -oE '\b[A-Z][A-Z0-9]*_[A-Z0-9_]+\b' <<<"$text" | shuf); do
    prefix=${name%_*}
    other=$(grep -hoE "localparam (\[[^]]*\] )?${prefix}_[A-Z0-9]+ " "${sources[@]}" |
      awk '{print $NF}' | grep -vx "$name" | shuf -n 1 || true)
    if [ -n "$other" ]; then
      sed -E "s/\b$name\b/$other/" <<<"$text"
      return
    fi
  done
}

mutate() {
  local file=$1 text=$2 choice name expression
  local -a applicable=()
  for choice in "${operators[@]}"; do
    expression=${choice#*|}
    if [ "$(sed -E "$expression" <<<"$text")" != "$text" ]; then
      applicable+=("$choice")
    fi
  done
  if [ -n "$(swap_constant "$file" "$text")" ]; then
    applicable+=("swap-constant|")
  fi
  [ ${#applicable[@]} -gt 0 ] || return 1
  choice=$(printf '%s\n' "${applicable[@]}" | shuf -n 1)
  name=${choice%%|*}
  expression=${choice#*|}
  if [ "$name" = swap-constant ]; then
    swap_constant "$file" "$text"
  else
    sed -E "$expression" <<<"$text"
  fi
}

# The unit's test function or file named after the module (or the module
# less its last word), else the unit's test folder
test_for() {
  local unit=$1 file=$2 module name found
  module=$(basename "$file" .v)
  module=${module#zl2_}
  for name in "$module" "${module%_*}"; do
    found=$(grep -HoE "def test_[a-z0-9_]*${name}\\(" dv/unit/"$unit"/test_*.py 2>/dev/null | head -n 1 || true)
    if [ -n "$found" ]; then
      found=${found%\(}
      echo "${found%%:*}::${found#*def }"
      return
    fi
    found=$(ls dv/unit/"$unit"/test_*"$name"*.py 2>/dev/null | head -n 1 || true)
    if [ -n "$found" ]; then
      echo "$found"
      return
    fi
  done
  echo "dv/unit/$unit"
}

next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 1}' "$table")

for unit in "$@"; do
  files=$(grep -vE '^\s*(//|\+|-|$)' "rtl/$unit.f")
  control=$(for f in $files; do logic_lines "$f"; done | while IFS= read -r row; do
    if is_control <<<"${row#*:*:}"; then echo "$row"; fi
  done)
  other=$(for f in $files; do logic_lines "$f"; done | while IFS= read -r row; do
    if ! is_control <<<"${row#*:*:}"; then echo "$row"; fi
  done)

  want_control=$(((count + 1) / 2))
  drawn=0
  for pool in control other; do
    [ "$pool" = control ] && limit=$want_control || limit=$count
    while IFS= read -r row; do
      [ -n "$row" ] || continue
      [ $drawn -lt "$limit" ] || break
      file=${row%%:*}
      rest=${row#*:}
      line=${rest%%:*}
      text=${rest#*:}
      if grep -qP "\t$file\t$line\t" "$table"; then continue; fi
      new=$(mutate "$file" "$text") || continue
      printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$text" "$new" \
        "$(test_for "$unit" "$file")" >>"$table"
      next_id=$((next_id + 1))
      drawn=$((drawn + 1))
    done < <(shuf <<<"${!pool}")
  done
done
