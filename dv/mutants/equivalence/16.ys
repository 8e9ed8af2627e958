# =============================================================================
# 16.ys
# Cholesky scale context reset value, mutant 16
# =============================================================================

# scale_ctx_q feeds only an assertion, so synthesis removes it. Each side is
# elaborated as synthesis sees it and cleared of logic without a load, of
# names and of source positions. The run script then requires the netlists
# of both sides to be identical, which proves the mutant equivalent at every
# port.

read_slang -D SYNTHESIS -I rtl/common rtl/pkg/mtn_pkg.sv rtl/pkg/mtn_lut_pkg.sv rtl/cholesky/mtn_chol_pkg.sv rtl/cholesky/mtn_chol_root.sv rtl/cholesky/mtn_cholesky.sv --top mtn_cholesky
hierarchy -top mtn_cholesky
proc
opt_clean -purge
setattr -unset src
setattr -mod -unset src
rename -hide w:*
write_rtlil netlist.il
