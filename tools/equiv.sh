#!/usr/bin/env bash
# =============================================================================
# equiv.sh
# Equivalence of one netlist module against its RTL
# =============================================================================

# Usage: tools/equiv.sh UNIT NETLIST STAGES WORKDIR [name=value ..]
# STAGES is a folder of synthesis stages for hints, or none. EQUIV_BOXES
# names modules that both designs hold as boxes compared at their pins, and
# the netlist must then lack their text. EQUIV_BUDGET_S, EQUIV_BUDGET_GB and
# EQUIV_THREADS bound the checker, and EQUIV_RESET names a reset to start from.
set -euo pipefail

unit=$1
netlist=$2
stages=$3
workdir=$4
shift 4
params=("$@")

nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs=(
  "$nldm/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$nldm/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$nldm/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$nldm/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_libs=(
  "$nldm/fakeregfile_64x64.lib"
)
budget=${EQUIV_BUDGET_S:-3600}
read -r -a boxes <<< "${EQUIV_BOXES:-}"

# =============================================================================
# Inputs one folder below the real working folder
# =============================================================================

rm -rf "$workdir"
mkdir -p "$workdir/in"
workdir=$(realpath "$workdir")
cp "$netlist" "$workdir/in/net.v"

# Stages can be large, so they are hard-linked where the file system allows.
# The checker refuses a symbolic link.
if [ "$stages" != none ]; then
  cp -r --link "$(realpath "$stages")" "$workdir/in/stages" 2> /dev/null \
    || cp -r "$stages" "$workdir/in/stages"
fi

# The register files come in as library cells without a function, so both
# designs hold them as boxes compared at their pins
lib_args=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  lib_args+=(--lib "$lib")
done
for box in "${boxes[@]}"; do
  lib_args+=(--blackbox "$box")
done
param_args=()
for param in "${params[@]}"; do
  param_args+=(-G "$param")
done

gatesyn ref --top "$unit" "${lib_args[@]}" \
  -D MTN_RAM_MACROS -D SYNTHESIS "${param_args[@]}" -f rtl/mtn_mimo.f \
  -o "$workdir/in/ref.v" --findings "$workdir/in/findings.txt" > "$workdir/ref.log" 2>&1

# The reference keeps x where the RTL leaves a value open. golden_x: free
# makes the netlist agree whatever such an x holds, which is the stricter
# claim, so the findings are only printed.
grep -E '^(x|z|undriven|full_case|parallel_case|latch) ' "$workdir/in/findings.txt" || true

# =============================================================================
# Job
# =============================================================================

quote_list() {
  local out="" item
  for item in "$@"; do
    out+="${out:+, }'$item'"
  done
  echo "[$out]"
}

cat > "$workdir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: $(quote_list "${cell_libs[@]}" "${macro_libs[@]}")
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
budget_wall_s: $budget
report_json: report.json
JOB
if [ "$stages" != none ]; then
  echo "hints: ['in/stages']" >> "$workdir/job.yaml"
fi
if [ -n "${EQUIV_BUDGET_GB:-}" ]; then
  echo "budget_rss_gb: $EQUIV_BUDGET_GB" >> "$workdir/job.yaml"
fi
if [ -n "${EQUIV_THREADS:-}" ]; then
  echo "threads: $EQUIV_THREADS" >> "$workdir/job.yaml"
fi

# With EQUIV_RESET (rst_ni=0) both designs start from that reset, held for
# one tick, so the pass covers every state reached from reset, not every
# power-up state of the netlist
if [ -n "${EQUIV_RESET:-}" ]; then
  echo "reset: {${EQUIV_RESET%%=*}: ${EQUIV_RESET#*=}}" >> "$workdir/job.yaml"
  echo "reset_cycles: 1" >> "$workdir/job.yaml"
fi

cd "$workdir"
status=0
eqcheck --config job.yaml > eq.log 2>&1 || status=$?
grep -h 'Verdict' eq.log || tail -5 eq.log
exit $status
