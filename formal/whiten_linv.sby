# =============================================================================
# whiten_linv.sby
# L^-1 reads and releases of mtn_whiten at MaxN = 16
# =============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
bmc: btor btormc
cover: smtbmc yices

[script]
read_slang --single-unit -U SYNTHESIS -I common mtn_formal_assert.svh mtn_pkg.sv mtn_round_pkg.sv mtn_fifo.sv mtn_ram_1r1w.sv mtn_whiten_pkg.sv mtn_whiten_program.sv mtn_whiten_operands.sv mtn_whiten_cells.sv mtn_whiten_tree.sv mtn_whiten_acc.sv mtn_whiten_bound.sv mtn_whiten_norms.sv mtn_whiten.sv mtn_linv_owner_check.sv mtn_linv_user_check.sv mtn_whiten_formal.sv --top mtn_whiten_formal
prep -top mtn_whiten_formal
opt_clean

[files]
formal/mtn_formal_assert.svh
formal/mtn_linv_owner_check.sv
formal/mtn_linv_user_check.sv
formal/mtn_whiten_formal.sv
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_round_pkg.sv
rtl/common/mtn_fifo.sv
rtl/common/mtn_ram_1r1w.sv
common/mtn_assert.svh rtl/common/mtn_assert.svh
rtl/whiten/mtn_whiten_pkg.sv
rtl/whiten/mtn_whiten_program.sv
rtl/whiten/mtn_whiten_operands.sv
rtl/whiten/mtn_whiten_cells.sv
rtl/whiten/mtn_whiten_tree.sv
rtl/whiten/mtn_whiten_acc.sv
rtl/whiten/mtn_whiten_bound.sv
rtl/whiten/mtn_whiten_norms.sv
rtl/whiten/mtn_whiten.sv
