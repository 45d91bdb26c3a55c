#!/usr/bin/env bash
# Applies each mutant of an enabled unit to a copy of the tree and runs the unit's test there.
# Killed: the test fails (assertion, mismatch or cycle watchdog). Survived: the test passes.
# A mutant that does not build or that runs out of wall-clock time is not a kill.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
out=build/mutants
limit=${MUTANT_TIMEOUT:-900}

# every copy shares this tree's compiler cache
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

enabled() {
  awk -v t="$1" '$2 == t && $3 == "yes" { found = 1 } END { exit !found }' dv/mutants/units.txt
}

# finds the drawn line by its text when edits above it have moved it
locate() {
  local file=$1 line=$2 old=$3
  if [ "$(sed -n "${line}p" "$file")" = "$old" ]; then
    echo "$line"
    return
  fi
  OLD="$old" awk '$0 == ENVIRON["OLD"] { print FNR }' "$file" | {
    mapfile -t hits
    [ "${#hits[@]}" -eq 1 ] && echo "${hits[0]}"
  }
}

# an earlier row with the same fault on the same file
twin_of() {
  ID="$1" FILE="$2" OLD="$3" NEW="$4" awk -F'\t' '$1 ~ /^M/ && $1 < ENVIRON["ID"] &&
    $3 == ENVIRON["FILE"] && $6 == ENVIRON["OLD"] && $7 == ENVIRON["NEW"] { print $1; exit }' "$table"
}

run_one() {
  local id=$1 class file line test old new copy at rc verdict
  IFS=$'\t' read -r id class file line test old new < <(awk -F'\t' -v id="$1" '$1 == id' "$table")
  if ! enabled "$test"; then
    printf '%s\t%s\tnot run, unit not enabled\n' "$id" "$test"
    return
  fi
  at=$(locate "$file" "$line" "$old")
  if [ -z "$at" ]; then
    printf '%s\t%s\tline gone\n' "$id" "$test"
    return
  fi
  twin=$(twin_of "$id" "$file" "$old" "$new")
  if [ -n "$twin" ] && [ -f "$out/$twin.tsv" ]; then
    printf '%s\t%s\t%s\n' "$id" "$test" "$(cut -f 3 "$out/$twin.tsv")"
    echo "$id: the same fault as $twin, whose verdict it takes" >"$out/$id.log"
    return
  fi
  copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv mk sw "$copy"/
  NEW="$new" awk -v n="$at" 'FNR == n { print ENVIRON["NEW"]; next } { print }' \
    "$file" >"$copy/$file"
  timeout "$limit" make -C "$copy" "$test" MDK_BUILD_DIR=build UNIT_COV_FLAGS= >"$copy.log" 2>&1
  rc=$?
  if grep -q 'TEST PASSED' "$copy.log" && [ $rc -eq 0 ]; then
    verdict=survived
  elif [ $rc -eq 124 ]; then
    verdict="timed out, no kill"
  elif grep -qE '%Fatal|Assertion failed|watchdog|mismatch|MISMATCH' "$copy.log"; then
    verdict=killed
  else
    verdict="build error, no kill"
  fi
  printf '%s\t%s\t%s\n' "$id" "$test" "$verdict"
  rm -rf "$copy"
}

case "${1:-}" in
  --one)
    run_one "$2"
    exit 0
    ;;
  --check) ;;
  *)
    echo "usage: $0 --one ID | --check" >&2
    exit 2
    ;;
esac

# every enabled mutant must be killed, unless it is listed as a known survivor
awk -F'\t' '$1 ~ /^M/ { print $1 }' "$table" | while read -r id; do
  cat "$out/$id.tsv" 2>/dev/null || printf '%s\t-\tno result\n' "$id"
done | sort >"$out/results.tsv"
cat "$out/results.tsv"
fail=0
while IFS=$'\t' read -r id test verdict; do
  case "$verdict" in
    killed | "not run, unit not enabled") ;;
    *)
      if grep -q "^$id	" dv/mutants/known_survivors.tsv 2>/dev/null; then
        echo "known: $id $verdict"
      else
        echo "FAIL: $id $verdict"
        fail=1
      fi
      ;;
  esac
done <"$out/results.tsv"
exit $fail
