# =============================================================================
# sched_abort.sby
# Scheduler share of the abort time bound
# =============================================================================

[tasks]
prove_start prove
prove_record prove
prove_fetch prove
bmc
cover

[options]
prove: mode prove
prove: timeout 900
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_sched_pkg.sv mtn_job_queue.sv mtn_desc_check.sv mtn_job_geometry.sv mtn_scheduler.sv mtn_sched_abort_formal.sv --top mtn_sched_abort_formal
prep -top mtn_sched_abort_formal
prove_start: chformal -assert -remove c:* c:abort_start_bound %d
prove_record: chformal -assert -remove c:* c:abort_record_bound %d
prove_fetch: chformal -assert -remove c:* c:abort_fetch_bound %d

[files]
formal/mtn_formal_assert.svh
formal/mtn_sched_abort_formal.sv
rtl/pkg/mtn_pkg.sv
rtl/scheduler/mtn_sched_pkg.sv
rtl/scheduler/mtn_job_queue.sv
rtl/scheduler/mtn_desc_check.sv
rtl/scheduler/mtn_job_geometry.sv
rtl/scheduler/mtn_scheduler.sv
common/mtn_assert.svh rtl/common/mtn_assert.svh
