# =============================================================================
# write_engine.sby
# Beats, strobes and bursts of mtn_write_engine
# =============================================================================

[tasks]
prove_bursts
bmc
bmc_deep
cover

[options]
prove_bursts: mode prove
prove_bursts: depth 3
bmc: mode bmc
bmc: depth 16
bmc_deep: mode bmc
bmc_deep: depth 20
cover: mode cover
cover: depth 16

[engines]
prove_bursts: smtbmc bitwuzla
bmc: smtbmc bitwuzla
bmc_deep: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_dma_pkg.sv mtn_fifo.sv mtn_ram_watch.sv mtn_write_engine.sv mtn_write_engine_formal.sv --top mtn_write_engine_formal

# The RAM model's free address and data are undriven. They are made free
# before prep, which would otherwise fold them to constants.
setundef -undriven -anyseq
prep -top mtn_write_engine_formal
memory_map
opt -fast
prove_bursts: chformal -assert -remove c:* c:outstanding_bursts c:burst_counts %u %d

[files]
formal/mtn_formal_assert.svh
formal/mtn_write_engine_formal.sv
formal/mtn_ram_watch.sv
rtl/pkg/mtn_pkg.sv
rtl/dma/mtn_dma_pkg.sv
rtl/common/mtn_fifo.sv
common/mtn_assert.svh rtl/common/mtn_assert.svh
rtl/dma/mtn_write_engine.sv
