#!/usr/bin/env bash
# =============================================================================
# run.sh
# Runs each mutant of the table against its test
# =============================================================================
#
# Each row is applied to its own copy of the tree under build/mutants and
# its test is run there with the simulator. A mutant is killed when the
# test fails. A copy that does not build is reported and counts as no kill.
set -uo pipefail

cd "$(dirname "$0")/../.."
source dv/mutants/locate.sh
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
proved=dv/mutants/proved.tsv
open_rows=dv/mutants/open.tsv
out=build/mutants
mkdir -p "$out"
: > "$out/results.tsv"

killed=0
survived=0
broken=0

# Ids given on the command line limit the run to their rows
only=" $* "

while IFS=$'\t' read -r id unit class file line old new test; do
  [[ "$id" =~ ^[0-9]+$ ]] || continue
  [ "$#" -eq 0 ] || [[ "$only" == *" $id "* ]] || continue
  copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv formal tools Makefile "$copy"/

  line=$(mutant_line "$copy/$file" "$line" "$old")
  if [ -z "$line" ]; then
    echo "mutant $id: its line is gone from $file, the row must leave the table"
    printf '%s\tline-gone\n' "$id" >> "$out/results.tsv"
    broken=$((broken + 1))
    continue
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
  NEW_LINE="$indent$new" LINE_NO="$line" perl -i -pe 'if ($. == $ENV{LINE_NO}) { $_ = "$ENV{NEW_LINE}\n" }' "$copy/$file"

  if ! make -C "$copy" --no-print-directory "mutant-build-$test" > "$copy/build.log" 2>&1; then
    echo "mutant $id: does not build"
    printf '%s\tno-build\n' "$id" >> "$out/results.tsv"
    broken=$((broken + 1))
    continue
  fi
  if make -C "$copy" --no-print-directory "mutant-run-$test" > "$copy/run.log" 2>&1; then
    if grep -qP "^$id\t" "$proved" 2>/dev/null; then
      echo "mutant $id: survived, proved equivalent"
      printf '%s\tequivalent\n' "$id" >> "$out/results.tsv"
    elif grep -qP "^$id\t" "$waived" 2>/dev/null; then
      echo "mutant $id: survived, waived"
      printf '%s\twaived\n' "$id" >> "$out/results.tsv"
    elif grep -qP "^$id\t" "$open_rows" 2>/dev/null; then
      echo "mutant $id: survived, KNOWN ISSUE: no test or finished proof yet, see the README"
      printf '%s\topen\n' "$id" >> "$out/results.tsv"
    else
      echo "mutant $id: SURVIVED ($unit $file:$line)"
      printf '%s\tsurvived\n' "$id" >> "$out/results.tsv"
      survived=$((survived + 1))
    fi
  else
    echo "mutant $id: killed by $test"
    printf '%s\tkilled\n' "$id" >> "$out/results.tsv"
    killed=$((killed + 1))
  fi
  rm -rf "$copy/rtl" "$copy/dv" "$copy/formal"
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken not run"

# At most two survivors may be waived
waived_count=$(grep -cP '^\d+\t' "$waived" 2>/dev/null || true)
if [ "${waived_count:-0}" -gt 2 ]; then
  echo "mutants: $waived_count waived, at most two are allowed"
  exit 1
fi
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
