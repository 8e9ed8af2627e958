#!/usr/bin/env bash
# =============================================================================
# faults_order.sh
# Planted faults of the merge and abort-time proofs
# =============================================================================
#
# Each fault edits one line of a copy of the RTL under build/formal. The task
# named in its row then keeps only the row's property, which must fail.
# Names given after the output folder limit the run to their rows, and
# FAULT_JOBS faults run side by side.
set -uo pipefail

cd "$(dirname "$0")/.."
out=${1:-build/formal/faults_order}
shift || true
only=" $* "
mkdir -p "$out"

# name | proof | task | property | file | original text | planted text
faults=$(cat <<'TABLE'
merge_order|group_merge|prove_read_order|merge_read_in_order|rtl/former/mtn_group_slots.sv|assign tri_grant_o = tri_request_i && !valid_q[tri_slot] && (expected_q[tri_slot] == tri_seq_i);|assign tri_grant_o = tri_request_i && !valid_q[tri_slot];
merge_complete|group_merge|prove_read_complete|merge_read_complete|rtl/former/mtn_group_slots.sv|if (inv_accept && inv_i.last) begin|if (inv_accept) begin
merge_presented|group_merge|prove_presented|merge_complete_presented|rtl/former/mtn_group_slots.sv|read_ptr_q              <= read_ptr_q + 1'b1;|read_ptr_q              <= read_ptr_q;
merge_gain|group_merge|prove_gain_order|merge_gain_in_order|rtl/former/mtn_group_slots.sv|gain_row.last                  = (gain_q.pending_row == last_row);|gain_row.last                  = 1'b1;
abort_start|sched_abort|bmc|abort_start_bound|rtl/scheduler/mtn_scheduler.sv|if (ending) begin\n          state_d  = SCHED_ABORT;|if (ending && dma_idle_i) begin\n          state_d  = SCHED_ABORT;
abort_record|sched_abort|bmc|abort_record_bound|rtl/scheduler/mtn_scheduler.sv|if (abort_done_i) begin\n          state_d = SCHED_FINISH;|if (abort_done_i && dma_idle_i) begin\n          state_d = SCHED_FINISH;
abort_fetch|sched_abort|bmc|abort_fetch_bound|rtl/scheduler/mtn_scheduler.sv|assign queue_pop = (state_q == SCHED_IDLE) && queue_valid && !ctrl_i.quiesce && !flush_i;|assign queue_pop = (state_q == SCHED_IDLE) && queue_valid && !ctrl_i.quiesce && !flush_i && dma_idle_i;
TABLE
)

parallel=${FAULT_JOBS:-1}

# One fault on its own copy, with its result in the copy's result file
run_fault() {
  local name=$1 proof=$2 task=$3 property=$4 file=$5 original=$6 planted=$7
  local copy=$out/$name start
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl formal "$copy"/

  # Plant the fault, which must match exactly once
  if ! python3 - "$copy/$file" "$original" "$planted" <<'PY'
import sys
path, original, planted = sys.argv[1], sys.argv[2].replace("\\n", "\n"), sys.argv[3].replace("\\n", "\n")
text = open(path).read()
if text.count(original) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(original, planted))
PY
  then
    echo "FAIL fault $name: original text not found once in $file" > "$copy/result"
    return
  fi

  # Keep only the property under test
  sed -e "s/^prep -top .*/&\nchformal -assert -remove c:* c:$property %d/" \
      "formal/$proof.sby" > "$copy/faults.sby"

  start=$SECONDS
  (cd "$copy" && sby -f -d run faults.sby "$task" > sby.log 2>&1)
  if grep -q "DONE (FAIL" "$copy/sby.log"; then
    echo "PASS fault $name: $property fails ($((SECONDS - start)) s)" > "$copy/result"
  else
    echo "FAIL fault $name: $property held on the faulty copy" > "$copy/result"
  fi
}

names=()
while IFS='|' read -r name proof task property file original planted; do
  [ "$#" -eq 0 ] || [[ "$only" == *" $name "* ]] || continue
  while (($(jobs -rp | wc -l) >= parallel)); do
    wait -n
  done
  rm -f "$out/$name/result"
  run_fault "$name" "$proof" "$task" "$property" "$file" "$original" "$planted" < /dev/null &
  names+=("$name")
done <<< "$faults"
wait

status=0
for name in "${names[@]}"; do
  if [ -f "$out/$name/result" ]; then
    cat "$out/$name/result"
  else
    echo "FAIL fault $name: no result"
    status=1
  fi
  if ! grep -q '^PASS' "$out/$name/result" 2>/dev/null; then
    status=1
  fi
done

exit $status
