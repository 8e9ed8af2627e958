# =============================================================================
# cov_linv.sby
# L^-1 buffer ownership of mtn_covariance at MaxN = 16
# =============================================================================

[tasks]
prove
bmc
cover
reach_both_held reach
reach_failed reach
reach_reused reach

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 80
cover: mode cover
cover: depth 70
reach: mode bmc
reach: depth 200
reach: expect fail

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices
reach: abc bmc3

[script]
~reach: read_slang --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_lut_pkg.sv mtn_chol_pkg.sv mtn_chol_root.sv mtn_ram_1r1w.sv mtn_cov_pkg.sv mtn_cov_rbuf.sv mtn_cov_attempt.sv mtn_cov_store.sv mtn_cov_lane.sv mtn_cov_linv.sv mtn_covariance.sv mtn_linv_owner_check.sv mtn_covariance_formal.sv --top mtn_covariance_formal
reach: read_slang -DFORMAL_REACH --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_lut_pkg.sv mtn_chol_pkg.sv mtn_chol_root.sv mtn_ram_1r1w.sv mtn_cov_pkg.sv mtn_cov_rbuf.sv mtn_cov_attempt.sv mtn_cov_store.sv mtn_cov_lane.sv mtn_cov_linv.sv mtn_covariance.sv mtn_linv_owner_check.sv mtn_covariance_formal.sv --top mtn_covariance_formal
prep -top mtn_covariance_formal

# Every pivot is free, so each attempt may end in a retry at any step, the
# saturation of every attempt is free, so any finished attempt may fail the
# span, and the span exponent is free. The lanes, the working store and the
# buffer contents then drive nothing that is checked and are removed.
cutpoint w:u_cov.pivot_q w:u_cov.saturated_q w:u_cov.exponent
opt_clean
reach_both_held: chformal -assert -remove c:* c:both_held %d
reach_failed: chformal -assert -remove c:* c:span_failed %d
reach_reused: chformal -assert -remove c:* c:buffer_reuse %d

[files]
formal/mtn_formal_assert.svh
formal/mtn_linv_owner_check.sv
formal/mtn_covariance_formal.sv
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_lut_pkg.sv
rtl/cholesky/mtn_chol_pkg.sv
rtl/cholesky/mtn_chol_root.sv
rtl/common/mtn_ram_1r1w.sv
common/mtn_assert.svh rtl/common/mtn_assert.svh
rtl/covariance/mtn_cov_pkg.sv
rtl/covariance/mtn_cov_rbuf.sv
rtl/covariance/mtn_cov_attempt.sv
rtl/covariance/mtn_cov_store.sv
rtl/covariance/mtn_cov_lane.sv
rtl/covariance/mtn_cov_linv.sv
rtl/covariance/mtn_covariance.sv
