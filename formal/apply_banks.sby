# =============================================================================
# apply_banks.sby
# Filter-bank ownership of mtn_apply at MaxN = 4, MaxM = 2
# =============================================================================

# One unbounded task per property keeps each proof to its own cone of logic
[tasks]
prove_write prove
prove_constants prove
prove_published prove
prove_free prove
prove_slice prove
prove_re prove
prove_pool prove
prove_states prove
bmc
cover

[options]
prove: mode prove
prove: timeout 1800
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_fifo.sv mtn_apply_pkg.sv mtn_filter_banks.sv mtn_re_assembly.sv mtn_adder_tree.sv mtn_mac_array.sv mtn_re_fifo.sv mtn_apply.sv mtn_apply_formal.sv --top mtn_apply_formal
prep -top mtn_apply_formal
prove_write: chformal -assert -remove c:* c:write_into_claimed %d
prove_constants: chformal -assert -remove c:* c:held_constants_kept %d
prove_published: chformal -assert -remove c:* c:published_bank_free %d
prove_free: chformal -assert -remove c:* c:free_bank_published %d
prove_slice: chformal -assert -remove c:* c:slice_in_own_bank %d
prove_re: chformal -assert -remove c:* c:re_in_own_bank %d
prove_pool: chformal -assert -remove c:* c:pool_conserved %d
prove_states: chformal -assert -remove c:* c:states_match_ports %d

[files]
formal/mtn_formal_assert.svh
formal/mtn_apply_formal.sv
rtl/pkg/mtn_pkg.sv
rtl/common/mtn_fifo.sv
common/mtn_assert.svh rtl/common/mtn_assert.svh
rtl/apply/mtn_apply_pkg.sv
rtl/apply/mtn_filter_banks.sv
rtl/apply/mtn_re_assembly.sv
rtl/apply/mtn_adder_tree.sv
rtl/apply/mtn_mac_array.sv
rtl/apply/mtn_re_fifo.sv
rtl/apply/mtn_apply.sv
