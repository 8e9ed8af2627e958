#!/usr/bin/env bash
# =============================================================================
# faults.sh
# Planted faults, one per proved property
# =============================================================================
#
# Each fault edits one line of a copy of the RTL under build/formal/faults.
# The bounded check of that copy keeps only the property named in the row,
# which must fail for the row to pass.
set -uo pipefail

cd "$(dirname "$0")/.."
out=${1:-build/formal/faults}
depth=${FAULT_DEPTH:-20}
mkdir -p "$out"

# property | file | original text | planted text
faults=$(cat <<'TABLE'
pool_conserved|rtl/apply/mtn_filter_banks.sv|assign queue_pop = issue_i && issue_last_of_group_i;|assign queue_pop = issue_i;
states_match_ports|rtl/apply/mtn_filter_banks.sv|state_d[bank] = BANK_CLAIMED;|state_d[bank] = BANK_FREE;
published_bank_free|rtl/apply/mtn_filter_banks.sv|if (state_q[bank] == BANK_FREE) begin|if (state_q[bank] != BANK_CLAIMED) begin
free_bank_published|rtl/apply/mtn_filter_banks.sv|for (int bank = FilterBanks - 1; bank >= 0; bank--) begin|for (int bank = FilterBanks - 1; bank >= 1; bank--) begin
write_into_claimed|rtl/apply/mtn_filter_banks.sv|write_valid_q <= coef_write_valid_i && !clear_i;|write_valid_q <= coef_write_valid_i;
held_constants_kept|rtl/apply/mtn_filter_banks.sv|if (commit_valid_i && commit_i.bank == BankWidth'(bank)) begin\n        const_q|if (commit_valid_i) begin\n        const_q
slice_in_own_bank|rtl/apply/mtn_re_assembly.sv|tag_q.bank          <= head_bank_i;|tag_q.bank          <= '0;
re_in_own_bank|rtl/apply/mtn_re_assembly.sv|tag_q.last_of_group <= end_group;|tag_q.last_of_group <= end_chunk;
TABLE
)

status=0
while IFS='|' read -r property file original planted; do
  copy=$out/$property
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
    echo "FAIL fault $property: original text not found once in $file"
    status=1
    continue
  fi

  # Keep only the property under test
  sed -e "s/^prep -top mtn_apply_formal$/&\nchformal -assert -remove c:* c:$property %d/" \
      -e "s/^bmc: depth .*/bmc: depth $depth/" formal/apply_banks.sby > "$copy/faults.sby"

  (cd "$copy" && sby -f -d run faults.sby bmc > sby.log 2>&1)
  if grep -q "failed assertion mtn_apply_formal.$property " "$copy/sby.log" &&
     grep -q "DONE (FAIL" "$copy/sby.log"; then
    step=$(grep -o "failed assertion mtn_apply_formal.$property .* step [0-9]*" "$copy/sby.log" |
           grep -o '[0-9]*$' | head -1)
    echo "PASS fault $property: fails at step $step"
  else
    echo "FAIL fault $property: the property held on the faulty copy"
    status=1
  fi
done <<< "$faults"

exit $status
