# =============================================================================
# group_merge.sby
# In-order merge of inverse and Cholesky groups
# =============================================================================

# The four properties are proved together by induction with the harness's
# strengthening invariants. Each PDR task keeps one property alone and does
# not finish on the shipped RTL, so only the planted faults use them.
[tasks]
induct
prove_read_order prove
prove_read_complete prove
prove_presented prove
prove_gain_order prove
cover

[options]
induct: mode prove
induct: depth 4
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 24

[engines]
induct: smtbmc yices
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_round_pkg.sv mtn_former_pkg.sv mtn_fifo.sv mtn_ram_1r1w.sv mtn_group_slots.sv mtn_group_slots_formal.sv --top mtn_group_slots_formal
prep -top mtn_group_slots_formal
prove_read_order: chformal -assert -remove c:* c:merge_read_in_order %d
prove_read_complete: chformal -assert -remove c:* c:merge_read_complete %d
prove_presented: chformal -assert -remove c:* c:merge_complete_presented %d
prove_gain_order: chformal -assert -remove c:* c:merge_gain_in_order %d

[files]
formal/mtn_formal_assert.svh
formal/mtn_group_slots_formal.sv
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_round_pkg.sv
rtl/former/mtn_former_pkg.sv
rtl/common/mtn_fifo.sv
rtl/common/mtn_ram_1r1w.sv
rtl/former/mtn_group_slots.sv
common/mtn_assert.svh rtl/common/mtn_assert.svh
