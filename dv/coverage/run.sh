#!/usr/bin/env bash
# =============================================================================
# run.sh
# Line, branch and cover point figures from the test data
# =============================================================================
#
# Usage: run.sh OUT UNIT_DATA... --top TOP_DATA...
# The Makefile passes the data files that the Verilator runs of make test
# wrote, one per unit seed and one per top-level test and seed
# (build/top/TEST.SEED.dat). A file missing from the list fails.
set -euo pipefail

cd "$(dirname "$0")/../.."
out=$1
shift
mkdir -p "$out"

status=0
data=()
top_data=()
top_given=0

# =============================================================================
# Data files
# =============================================================================

for file in "$@"; do
  if [[ $file == --top ]]; then
    top_given=1
    continue
  fi
  if [[ -s $file ]]; then
    data+=("$file")
    ((top_given)) && top_data+=("$file")
    continue
  fi
  echo "FAIL coverage: no data in $file"
  status=1
done

# =============================================================================
# Merge and report
# =============================================================================

((${#data[@]})) || { echo "FAIL coverage: no data"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${data[@]}"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat"
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/annotate.log"

# Lines come from the merged line points. Branches are the points of every
# if, else, elsif, case item and conditional arm, counted once per source
# point and parameter set, because each testbench adds its own copy.
# Lines between `ifndef SYNTHESIS and its `else or `endif hold checks, which
# synthesis never sees, so they are left out of the figures.
awk -v target=90 -v info="$out/merged.info" -v data="$out/merged.dat" '
  FNR == 1 { file = FILENAME; skip = 0 }
  FILENAME != info && FILENAME != data {
    if ($0 ~ /^[ \t]*`ifndef SYNTHESIS/) { skip = 1 }
    else if (skip && $0 ~ /^[ \t]*`(else|endif)/) { skip = 0 }
    if (skip) { excluded[file, FNR] = 1 }
    next
  }
  FILENAME == info && /^SF:/ { source = substr($0, 4); keep = (source ~ /^rtl\//); next }
  FILENAME == info && /^DA:/ && keep {
    split(substr($0, 4), field, ",")
    if ((source, field[1]) in excluded) { lines_excluded++; next }
    lines[source]++
    if (field[2] > 0) { lines_hit[source]++ }
    next
  }
  FILENAME == data && /^C / {
    count = $NF
    sub(/^C .\001/, ""); sub(/. [0-9]+$/, "")
    split($0, pair, "\001")
    delete point
    for (item in pair) { split(pair[item], kv, "\002"); point[kv[1]] = kv[2] }
    if (point["f"] !~ /^rtl\// || point["o"] == "block") { next }
    if ((point["f"], point["l"]) in excluded) { excluded_point[point["f"], point["l"], point["n"]] = 1; next }
    key = point["f"] SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["o"] SUBSEP point["page"]
    branch_file[key] = point["f"]
    if (count > 0) { branch_taken[key] = 1 }
  }
  END {
    for (key in excluded_point) { branches_excluded++ }
    for (key in branch_file) {
      branches[branch_file[key]]++
      if (key in branch_taken) { branches_hit[branch_file[key]]++ }
    }
    printf "%-44s %14s %14s\n", "File", "Lines", "Branches"
    for (source in lines) {
      printf "%-44s %5d/%-5d %3.0f%% %5d/%-5d %3.0f%%\n", source, lines_hit[source],
        lines[source], 100 * lines_hit[source] / lines[source], branches_hit[source],
        branches[source], branches[source] ? 100 * branches_hit[source] / branches[source] : 100
      line_total += lines[source]; line_hit_total += lines_hit[source]
      branch_total += branches[source]; branch_hit_total += branches_hit[source]
    }
    line_pct = 100 * line_hit_total / line_total
    branch_pct = 100 * branch_hit_total / branch_total
    printf "%-44s %5d/%-5d %3.1f%% %5d/%-5d %3.1f%%\n", "Total", line_hit_total, line_total,
      line_pct, branch_hit_total, branch_total, branch_pct
    printf "Excluded under ifndef SYNTHESIS: %d lines, %d branch points\n", lines_excluded,
      branches_excluded
    verdict = (line_pct >= target && branch_pct >= target) ? "PASS" : "FAIL"
    printf "%s coverage: target %d%% of lines and branches\n", verdict, target
    exit verdict == "FAIL"
  }
' $(sed -n 's/^SF://p' "$out/merged.info" | grep '^rtl/' | sort -u) "$out/merged.info" \
  "$out/merged.dat" | tee "$out/summary.txt" || status=1

# =============================================================================
# Cover points of the test plan
# =============================================================================

if ((top_given)); then
  if ((${#top_data[@]})); then
    verilator_coverage --write "$out/top.dat" "${top_data[@]}"
    python3 dv/coverage/points.py doc/verification.rst "$out/top.dat" \
      | tee "$out/points.txt" || status=1
  else
    echo "FAIL functional coverage: no data from the top-level runs"
    status=1
  fi
fi
exit $status
