# =============================================================================
# 39.ys
# Covariance pivot valid reset value, mutant 39
# =============================================================================

# pivot_valid_q keeps its load, so the two netlists differ in its reset value.
# Each side is elaborated here with its names kept, and 39.prove.ys compares
# the two sides from reset.

read_slang -D SYNTHESIS -I rtl/common rtl/pkg/mtn_pkg.sv rtl/pkg/mtn_lut_pkg.sv rtl/cholesky/mtn_chol_pkg.sv rtl/cholesky/mtn_chol_root.sv rtl/common/mtn_ram_1r1w.sv rtl/covariance/mtn_cov_pkg.sv rtl/covariance/mtn_cov_rbuf.sv rtl/covariance/mtn_cov_attempt.sv rtl/covariance/mtn_cov_store.sv rtl/covariance/mtn_cov_lane.sv rtl/covariance/mtn_cov_linv.sv rtl/covariance/mtn_covariance.sv --top mtn_covariance
hierarchy -top mtn_covariance
proc
flatten
hierarchy -top mtn_covariance
memory_dff
memory_collect
opt_clean
write_rtlil netlist.il
