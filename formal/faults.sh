#!/usr/bin/env bash
# =============================================================================
# faults.sh
# Planted faults, one per proved property
# =============================================================================
#
# Each fault edits one line of a copy of the RTL under build/formal/faults.
# The bounded check of that copy keeps only the property named in the row,
# which must fail for the row to pass. These are deliberate test bugs and
# never reach the RTL of the repository. FAULT_ONLY, a list of proofs,
# limits the run to their rows.
set -uo pipefail

cd "$(dirname "$0")/.."
out=${1:-build/formal/faults}
depth=${FAULT_DEPTH:-}
mkdir -p "$out"

# proof | property | file | original text | planted text
faults=$(cat <<'TABLE'
apply_banks|pool_conserved|rtl/apply/mtn_filter_banks.sv|assign queue_pop = issue_i && issue_last_of_group_i;|assign queue_pop = issue_i;
apply_banks|states_match_ports|rtl/apply/mtn_filter_banks.sv|state_d[bank] = BANK_CLAIMED;|state_d[bank] = BANK_FREE;
apply_banks|published_bank_free|rtl/apply/mtn_filter_banks.sv|if (state_q[bank] == BANK_FREE) begin|if (state_q[bank] != BANK_CLAIMED) begin
apply_banks|free_bank_published|rtl/apply/mtn_filter_banks.sv|for (int bank = FilterBanks - 1; bank >= 0; bank--) begin|for (int bank = FilterBanks - 1; bank >= 1; bank--) begin
apply_banks|write_into_claimed|rtl/apply/mtn_filter_banks.sv|write_valid_q <= coef_write_valid_i && !clear_i;|write_valid_q <= coef_write_valid_i;
apply_banks|held_constants_kept|rtl/apply/mtn_filter_banks.sv|if (commit_valid_i && commit_i.bank == BankWidth'(bank)) begin\n        const_q|if (commit_valid_i) begin\n        const_q
apply_banks|slice_in_own_bank|rtl/apply/mtn_re_assembly.sv|tag_q.bank          <= head_bank_i;|tag_q.bank          <= '0;
apply_banks|re_in_own_bank|rtl/apply/mtn_re_assembly.sv|tag_q.last_of_group <= end_group;|tag_q.last_of_group <= end_chunk;
registers_completion|fifo_never_overflows|rtl/common/mtn_fifo.sv|assign in_ready_o  = (count_q != CountWidth'(Depth));|assign in_ready_o  = (count_q < CountWidth'(2));
registers_completion|records_in_write_order|rtl/registers/mtn_registers.sv|.out_ready_i(pop_request),|.out_ready_i(completion_valid_i),
registers_completion|push_tag_forwarded|rtl/registers/mtn_registers.sv|push_q.tag             <= push_tag_q;|push_q.tag             <= pwdata_i[TagWidth-1:0];
registers_completion|push_from_descriptor_write|rtl/registers/mtn_registers.sv|push_valid_q <= push_accept;|push_valid_q <= push_request;
write_engine|written_to_address|rtl/dma/mtn_write_engine.sv|open_q.next   <= open_q.next + 1'b1;|open_q.next   <= open_q.next + 2'd2;
write_engine|wstrb_zero_in_abort|rtl/dma/mtn_write_engine.sv|      if (abort_i) begin|      if (abort_i ^ w_word[StageWidth]) begin
write_engine|written_once|rtl/dma/mtn_write_engine.sv|assign w_last = (w_count_q + 1'b1) == wq_beats;|assign w_last = w_count_q == wq_beats;
write_engine|idle_after_writes|rtl/dma/mtn_write_engine.sv|!w_fifo_valid && !wvalid_q && (b_pending_q == '0) && !aw_load;|!aw_load;
write_engine|wlast_on_length|rtl/dma/mtn_write_engine.sv|aw_len_q   <= AxiLenWidth'(load_beats - 1'b1);|aw_len_q   <= AxiLenWidth'(load_beats);
cov_linv|linv_write_free|rtl/covariance/mtn_covariance.sv|assign publish  = (state_q == SeqPublish);|assign publish  = (state_q == SeqCopy);
cov_linv|linv_write_in_span_buffer|rtl/covariance/mtn_covariance.sv|.write_buf_i  (rbuf_span_q[0]),|.write_buf_i  (rbuf_span[0]),
cov_linv|linv_held_kept|rtl/covariance/mtn_cov_linv.sv|if (set_i && (set_buf_i == LinvBufferWidth'(b))) begin|if ((set_i != valid_q[b]) && (set_buf_i == LinvBufferWidth'(b))) begin
cov_linv|linv_released_freed|rtl/covariance/mtn_cov_linv.sv|end else if (release_i && (release_buf_i == LinvBufferWidth'(b))) begin|end else if (release_i && (release_buf_i != LinvBufferWidth'(b))) begin
cov_linv|linv_published_in_order|rtl/covariance/mtn_covariance.sv|publish_info.span     = rbuf_span_q;|publish_info.span     = rbuf_span;
cov_linv|linv_clear_empties|rtl/covariance/mtn_covariance.sv|end else if (job_clear_i) begin\n      taken_q     <= '0;|end else if (job_clear_i) begin\n      taken_q     <= taken_q;
whiten_linv|linv_read_in_span|rtl/whiten/mtn_whiten.sv|assign linv_read_en_o    = issue_q.valid && (issue_q.mode != ISSUE_PASS) && !issue_q.kept_diag;|assign linv_read_en_o    = issue_q.valid && !issue_q.kept_diag;
whiten_linv|linv_release_in_order|rtl/whiten/mtn_whiten.sv|linv_release_buf_o <= release_buffer_q;|linv_release_buf_o <= ~release_buffer_q;
whiten_linv|linv_release_after_last|rtl/whiten/mtn_whiten.sv|span_end &&\n                         (issue_d.mode != ISSUE_TILDE);|span_end;
TABLE
)

parallel=${FAULT_JOBS:-3}

# One fault on its own copy, with its result in the copy's result file
run_fault() {
  local proof=$1 property=$2 file=$3 original=$4 planted=$5
  local copy=$out/$property
  local top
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
    echo "FAIL fault $property: original text not found once in $file" > "$copy/result"
    return
  fi

  # Keep only the property under test
  top=$(sed -n 's/^prep -top //p' "formal/$proof.sby")
  sed -e "s/^prep -top $top$/&\nchformal -assert -remove c:* c:$property %d/" \
      -e "${depth:+s/^bmc: depth .*/bmc: depth $depth/}" "formal/$proof.sby" > "$copy/faults.sby"

  # The btor engine names no property, which is the only one kept
  (cd "$copy" && sby -f -d run faults.sby bmc > sby.log 2>&1)
  if grep -q "failed assertion $top.$property " "$copy/sby.log" &&
     grep -q "DONE (FAIL" "$copy/sby.log"; then
    step=$(grep -o "failed assertion $top.$property .* step [0-9]*" "$copy/sby.log" |
           grep -o '[0-9]*$' | head -1)
    echo "PASS fault $property: fails at step $step" > "$copy/result"
  elif grep -q "btor btormc) returned FAIL" "$copy/sby.log" &&
       grep -q "DONE (FAIL" "$copy/sby.log"; then
    step=$(grep -o "reachable at bound k = [0-9]*" "$copy/sby.log" | grep -o '[0-9]*$' | head -1)
    echo "PASS fault $property: fails at step $step" > "$copy/result"
  else
    echo "FAIL fault $property: the property held on the faulty copy" > "$copy/result"
  fi
}

properties=()
while IFS='|' read -r proof property file original planted; do
  if [ -n "${FAULT_ONLY:-}" ] && [[ " $FAULT_ONLY " != *" $proof "* ]]; then
    continue
  fi
  while (($(jobs -rp | wc -l) >= parallel)); do
    wait -n
  done
  run_fault "$proof" "$property" "$file" "$original" "$planted" &
  properties+=("$property")
done <<< "$faults"
wait

status=0
for property in "${properties[@]}"; do
  if [ -f "$out/$property/result" ]; then
    cat "$out/$property/result"
  else
    echo "FAIL fault $property: no result"
    status=1
  fi
  if ! grep -q '^PASS' "$out/$property/result" 2>/dev/null; then
    status=1
  fi
done

exit $status
