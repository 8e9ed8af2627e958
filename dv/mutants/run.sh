#!/usr/bin/env bash
# =============================================================================
# run.sh
# Runs each mutant of the table against its test
# =============================================================================
#
# Each test of the rows first runs on a copy of the unmodified tree, and
# the run fails if one of them fails there. Then each row is applied to its
# own copy of the tree under build/mutants and its test is run there with
# the simulator, JOBS runs at a time. A mutant is killed only when a seed
# ends on a failed check of the testbench or an assertion (the cycle
# watchdog is one). A copy that does not build, a run past its time budget
# or one that ends in any other way is reported and counts as no kill.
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

# A mutant's run may take MUTANT_TIME_FACTOR times the wall time of its
# test on the unmodified tree and MUTANT_TIME_EXTRA_S more
clean_budget=${MUTANT_CLEAN_TIMEOUT_S:-3600}
time_factor=${MUTANT_TIME_FACTOR:-5}
time_extra=${MUTANT_TIME_EXTRA_S:-120}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv formal tools Makefile "$1"/
}

# Builds and runs TEST in COPY within BUDGET seconds for each step, and
# prints how it ended: pass, no-build, check, timeout or other
run_test() {
  local copy=$1 test=$2 budget=$3 status=$PWD/$1/status file code ends
  if ! timeout -k 10 "$budget" make -C "$copy" --no-print-directory "mutant-build-$test" \
       > "$copy/build.log" 2>&1; then
    echo no-build
    return
  fi
  timeout -k 10 "$budget" make -C "$copy" --no-print-directory "mutant-run-$test" \
    MUTANT_STATUS="$status" > "$copy/run.log" 2>&1
  code=$?
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
    echo timeout
    return
  fi
  ends=$(for file in "$status"/seed*.status; do tools/sim_end.sh "$file"; done | sort -u)
  if [ "$code" -eq 0 ] && [ "$ends" = pass ]; then
    echo pass
  elif [ "$code" -ne 0 ] && [[ "$ends" == *check* ]]; then
    echo check
  else
    echo other
  fi
}

# One test on the unmodified tree. Its end and wall time go to
# $out/clean-TEST.result.
run_clean() {
  local test=$1 copy=$out/clean-$1 start ended
  copy_tree "$copy"
  start=$(date +%s)
  ended=$(run_test "$copy" "$test" "$clean_budget")
  printf '%s\t%s\t%s\n' "$test" "$ended" "$(($(date +%s) - start))" > "$out/clean-$test.result"
  echo "clean $test: $ended in $(($(date +%s) - start)) s"
  rm -rf "$copy/rtl" "$copy/dv" "$copy/formal"
}

# One row on its own copy. Its verdict goes to $out/ID.result.
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 new=$5 test=$6 old=$7
  local copy=$out/$id indent verdict message budget ended
  budget=$(($(cut -f3 "$out/clean-$test.result") * time_factor + time_extra))
  copy_tree "$copy"

  line=$(mutant_line "$copy/$file" "$line" "$old")
  if [ -z "$line" ]; then
    verdict=line-gone
    message="its line is gone from $file, the row must leave the table"
  else
    indent=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
    NEW_LINE="$indent$new" LINE_NO="$line" \
      perl -i -pe 'if ($. == $ENV{LINE_NO}) { $_ = "$ENV{NEW_LINE}\n" }' "$copy/$file"

    ended=$(run_test "$copy" "$test" "$budget")
    if [ "$ended" = no-build ]; then
      verdict=no-build
      message="does not build"
    elif [ "$ended" = timeout ]; then
      verdict=timeout
      message="ran past its $budget s, no kill"
    elif [ "$ended" = other ]; then
      verdict=no-verdict
      message="ended without a failed check, no kill (see $copy/run.log)"
    elif [ "$ended" = pass ]; then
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
    elif [ "$ended" = check ]; then
      verdict=killed
      message="killed by $test"
    else
      verdict=no-verdict
      message="ended as $ended, no kill"
    fi
    rm -rf "$copy/rtl" "$copy/dv" "$copy/formal"
  fi
  echo "mutant $id: $message"
  printf '%s\t%s\n' "$id" "$verdict" > "$out/$id.result"
}

# =============================================================================
# Tests on the unmodified tree, JOBS at a time
# =============================================================================

selected() {
  while IFS=$'\t' read -r id unit class file line old new test; do
    [[ "$id" =~ ^[0-9]+$ ]] || continue
    [ "$only" = "  " ] || [[ "$only" == *" $id "* ]] || continue
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$new" "$test" "$old"
  done < "$table"
}

tests=$(selected | cut -f6 | sort -u)
for test in $tests; do
  rm -f "$out/clean-$test.result"
  while (($(jobs -rp | wc -l) >= parallel)); do wait -n; done
  run_clean "$test" < /dev/null &
done
wait

clean_failed=0
for test in $tests; do
  ended=$(cut -f2 "$out/clean-$test.result" 2>/dev/null)
  if [ "$ended" != pass ]; then
    echo "mutants: $test ends as ${ended:-nothing} on the unmodified tree ($out/clean-$test)"
    clean_failed=1
  fi
done
[ "$clean_failed" -eq 0 ] || exit 1

# =============================================================================
# Rows, JOBS at a time
# =============================================================================

ids=()
while IFS=$'\t' read -r id unit file line new test old; do
  ids+=("$id")
  rm -f "$out/$id.result"
  while (($(jobs -rp | wc -l) >= parallel)); do wait -n; done
  run_row "$id" "$unit" "$file" "$line" "$new" "$test" "$old" < /dev/null &
done < <(selected)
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
    line-gone | no-build | timeout | no-verdict) broken=$((broken + 1)) ;;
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
