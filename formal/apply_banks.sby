# =============================================================================
# apply_banks.sby
# Filter-bank ownership of mtn_apply at MaxN = 4, MaxM = 2
# =============================================================================

# One induction proves the eight properties with their helper invariants
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_fifo.sv mtn_apply_pkg.sv mtn_filter_banks.sv mtn_re_assembly.sv mtn_adder_tree.sv mtn_mac_array.sv mtn_re_fifo.sv mtn_apply.sv mtn_apply_formal.sv --top mtn_apply_formal
prep -top mtn_apply_formal

# The proof frees samples, coefficients and taps, since no property reads
# them and their multipliers would dominate the solver's time.
prove: flatten
prove: cutpoint w:u_apply.taps w:u_apply.coefs w:u_apply.samples
prove: opt_clean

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
