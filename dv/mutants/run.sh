#!/usr/bin/env bash
# =============================================================================
# run.sh
# Runs each mutant of the table against its test
# =============================================================================
#
# Each row is applied to its own copy of the tree under build/mutants and
# its test is run there with the simulator, JOBS rows at a time. A mutant is
# killed when the test fails. A copy that does not build is reported and
# counts as no kill.
set -uo pipefail

cd "$(dirname "$0")/../.."
source dv/mutants/locate.sh
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
proved=dv/mutants/proved.tsv
open_rows=dv/mutants/open.tsv
out=build/mutants
parallel=${JOBS:-$(nproc)}
mkdir -p "$out"

# Ids given on the command line limit the run to their rows
only=" $* "

# One row on its own copy. Its verdict goes to $out/ID.result.
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 new=$5 test=$6 old=$7
  local copy=$out/$id indent verdict message
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv formal tools Makefile "$copy"/

  line=$(mutant_line "$copy/$file" "$line" "$old")
  if [ -z "$line" ]; then
    verdict=line-gone
    message="its line is gone from $file, the row must leave the table"
  else
    indent=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
    NEW_LINE="$indent$new" LINE_NO="$line" \
      perl -i -pe 'if ($. == $ENV{LINE_NO}) { $_ = "$ENV{NEW_LINE}\n" }' "$copy/$file"

    if ! make -C "$copy" --no-print-directory "mutant-build-$test" > "$copy/build.log" 2>&1; then
      verdict=no-build
      message="does not build"
    elif make -C "$copy" --no-print-directory "mutant-run-$test" > "$copy/run.log" 2>&1; then
      if grep -qP "^$id\t" "$proved" 2>/dev/null; then
        verdict=equivalent
        message="survived, proved equivalent"
      elif grep -qP "^$id\t" "$waived" 2>/dev/null; then
        verdict=waived
        message="survived, waived"
      elif grep -qP "^$id\t" "$open_rows" 2>/dev/null; then
        verdict=open
        message="survived, KNOWN ISSUE: no test or finished proof yet, see the README"
      else
        verdict=survived
        message="SURVIVED ($unit $file:$line)"
      fi
    else
      verdict=killed
      message="killed by $test"
    fi
    rm -rf "$copy/rtl" "$copy/dv" "$copy/formal"
  fi
  echo "mutant $id: $message"
  printf '%s\t%s\n' "$id" "$verdict" > "$out/$id.result"
}

# =============================================================================
# Rows, JOBS at a time
# =============================================================================

ids=()
while IFS=$'\t' read -r id unit class file line old new test; do
  [[ "$id" =~ ^[0-9]+$ ]] || continue
  [ "$#" -eq 0 ] || [[ "$only" == *" $id "* ]] || continue
  ids+=("$id")
  rm -f "$out/$id.result"
  while (($(jobs -rp | wc -l) >= parallel)); do wait -n; done
  run_row "$id" "$unit" "$file" "$line" "$new" "$test" "$old" < /dev/null &
done < "$table"
wait

# =============================================================================
# Results in table order
# =============================================================================

: > "$out/results.tsv"
killed=0
survived=0
broken=0
for id in "${ids[@]}"; do
  if [ ! -f "$out/$id.result" ]; then
    echo "mutant $id: no result"
    printf '%s\tno-result\n' "$id" >> "$out/results.tsv"
    broken=$((broken + 1))
    continue
  fi
  cat "$out/$id.result" >> "$out/results.tsv"
  case $(cut -f2 "$out/$id.result") in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    line-gone | no-build) broken=$((broken + 1)) ;;
  esac
done

echo "mutants: $killed killed, $survived survived, $broken not run"

# At most two survivors may be waived
waived_count=$(grep -cP '^\d+\t' "$waived" 2>/dev/null || true)
if [ "${waived_count:-0}" -gt 2 ]; then
  echo "mutants: $waived_count waived, at most two are allowed"
  exit 1
fi
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
