# =============================================================================
# registers_completion.sby
# Completion FIFO and push reservation of mtn_registers
# =============================================================================

[tasks]
prove
bmc
cover
cover_full

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 40
cover_full: mode cover
cover_full: depth 104

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices
cover_full: smtbmc yices

[script]
~cover_full: read_slang --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_fifo.sv mtn_regs_pkg.sv mtn_template_bank.sv mtn_registers.sv mtn_registers_formal.sv --top mtn_registers_formal
cover_full: read_slang -DFORMAL_COVER_FULL --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_fifo.sv mtn_regs_pkg.sv mtn_template_bank.sv mtn_registers.sv mtn_registers_formal.sv --top mtn_registers_formal
prep -top mtn_registers_formal
memory_map
opt -fast

[files]
formal/mtn_formal_assert.svh
formal/mtn_registers_formal.sv
rtl/pkg/mtn_pkg.sv
rtl/common/mtn_fifo.sv
common/mtn_assert.svh rtl/common/mtn_assert.svh
rtl/registers/mtn_regs_pkg.sv
rtl/registers/mtn_template_bank.sv
rtl/registers/mtn_registers.sv
