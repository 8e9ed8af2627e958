#!/usr/bin/env bash
# =============================================================================
# run.sh
# Line and branch coverage of the RTL from the tests
# =============================================================================
#
# Usage: run.sh OUT UNIT:FILELIST:TOP[:CSOURCE] ... [top:TEST:SEED ...]
# The Makefile passes its unit table, so the builds match the unit tests.
# The top-level tests share one build of the top-level testbench, which also
# collects the cover points of the test plan.
set -euo pipefail

cd "$(dirname "$0")/../.."
out=$1
shift
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"

flags=(--binary --timing --assert --timescale 1ns/1ps --coverage-line
       -Wno-fatal -Wno-lint -Wno-style -j "$jobs"
       -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
       -CFLAGS "-O0 -I$PWD/dv/model" -LDFLAGS -lm
       dv/coverage/coverage.vlt)

status=0
data=()
top_tests=()

# =============================================================================
# Unit testbenches
# =============================================================================

for entry in "$@"; do
  IFS=: read -r name list top csource <<< "$entry"
  if [[ $name == top ]]; then
    top_tests+=("$list:$top")
    continue
  fi
  dir=$out/unit/$name
  mkdir -p "$dir"
  if ! verilator "${flags[@]}" -f "$list" $csource --top-module "$top" \
      -Mdir "$dir/obj" -o tb > "$dir/build.log" 2>&1; then
    echo "FAIL coverage build $name"
    status=1
    continue
  fi
  for seed in ${UNIT_SEEDS:-1 2}; do
    if "$dir/obj/tb" +seed=$seed +verilator+seed+$seed \
        +verilator+coverage+file+"$dir/seed$seed.dat" > "$dir/seed$seed.log" 2>&1; then
      echo "PASS coverage run $name seed $seed"
    else
      echo "FAIL coverage run $name seed $seed"
      status=1
    fi
    [[ -f $dir/seed$seed.dat ]] && data+=("$dir/seed$seed.dat")
  done
done

# =============================================================================
# Top-level testbench
# =============================================================================

# Tests in TOP_KNOWN_FAILING may fail. Their data is then left out.
run_top() {
  local test=$1 seed=$2 dir=$3
  local data=$dir/$test.$seed.dat
  rm -f "$data" "$dir/$test.$seed.failed"
  if "$dir/obj/tb" +TEST=$test +SEED=$seed +verilator+seed+$seed \
      +verilator+coverage+file+"$data" > "$dir/$test.$seed.log" 2>&1; then
    if [[ -f $data ]]; then
      echo "PASS coverage run top $test seed $seed"
    else
      echo "FAIL coverage run top $test seed $seed wrote no data"
      touch "$dir/$test.$seed.failed"
    fi
  elif [[ " ${TOP_KNOWN_FAILING:-} " == *" $test "* ]]; then
    echo "KNOWN ISSUE coverage run top $test seed $seed fails, see the README"
    rm -f "$data"
  else
    echo "FAIL coverage run top $test seed $seed"
    rm -f "$data"
    touch "$dir/$test.$seed.failed"
  fi
}

top_data=()
if ((${#top_tests[@]})); then
  dir=$out/top
  mkdir -p "$dir"
  if verilator "${flags[@]}" --coverage-user -f dv/tb/tb.f dv/model/*.c dv/tb/*.c \
      --top-module tb_top -Mdir "$dir/obj" -o tb > "$dir/build.log" 2>&1; then
    for pair in "${top_tests[@]}"; do
      while (($(jobs -rp | wc -l) >= jobs)); do wait -n || true; done
      run_top "${pair%%:*}" "${pair##*:}" "$dir" &
    done
    wait
    for pair in "${top_tests[@]}"; do
      run=$dir/${pair%%:*}.${pair##*:}
      if [[ -f $run.failed ]]; then status=1; fi
      if [[ -f $run.dat ]]; then top_data+=("$run.dat"); fi
    done
    data+=("${top_data[@]}")
  else
    echo "FAIL coverage build top"
    status=1
  fi
fi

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

if ((${#top_tests[@]})); then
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
