#!/usr/bin/env bash
# Draws mutant lines with shuf and prints table rows: id, class, file, line, test, old, new.
# Run once; a later draw appends rows with new ids and never rewrites old ones.
set -euo pipefail
cd "$(dirname "$0")/../.."

per_class=${MUTANTS_PER_CLASS:-15}
per_control=${MUTANTS_CONTROL:-$per_class}
per_data=${MUTANTS_DATA:-$per_class}
first_id=${MUTANTS_FIRST_ID:-1}
seed=${MUTANTS_SEED:-medick-demux}

# fixed operator list, tried in this order on each drawn line
ops_old=(' == ' ' != ' ' && ' ' || ' ' + 1' ' - 1' ' < ' ' >= ' "1'b1" "1'b0" ' & ' ' | ' ' ^ ')
ops_new=(' != ' ' == ' ' || ' ' && ' ' + 2' ' - 2' ' <= ' ' > ' "1'b0" "1'b1" ' | ' ' & ' ' | ')

unit_test() {
  local unit
  unit=$(basename "$1" .v | sed -e 's/^mdk_//' -e 's/_.*//')
  awk -v u="$unit" '$1 == u { print $2 }' dv/mutants/units.txt
}

candidates() {
  local file
  for file in rtl/mdk_*.v; do
    [ "$file" = rtl/mdk_top.v ] && continue
    awk -v f="$file" '
      /^[ \t]*\/\// { next }
      /^[ \t]*(input|output|wire|reg|localparam|parameter|`include)/ { next }
      /==|!=|&&|\|\||\+ 1|- 1| < | >= |1.b[01]| & | \| | \^ / {
        class = ($0 ~ /if \(|case|valid|ready|state|count|ptr|full|empty|busy|stall|_en\b|start|done/) ? "control" : "data"
        print class "\t" f "\t" FNR
      }' "$file"
  done
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null
}

all=$(candidates)
drawn=$( { grep -P '^control\t' <<<"$all" | shuf -n "$per_control" --random-source=<(random_source);
           grep -P '^data\t' <<<"$all" | shuf -n "$per_data" --random-source=<(random_source); } )

id=$first_id
while IFS=$'\t' read -r class file line; do
  old=$(sed -n "${line}p" "$file")
  new=""
  for i in "${!ops_old[@]}"; do
    if [[ "$old" == *"${ops_old[$i]}"* ]]; then
      new=${old/"${ops_old[$i]}"/"${ops_new[$i]}"}
      break
    fi
  done
  [ -n "$new" ] || continue
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$class" "$file" "$line" "$(unit_test "$file")" "$old" "$new"
  id=$((id + 1))
done <<<"$drawn"
