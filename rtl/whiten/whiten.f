rtl/whiten/mtn_whiten_pkg.sv
rtl/whiten/mtn_whiten_program.sv
rtl/whiten/mtn_whiten_operands.sv
rtl/whiten/mtn_whiten_cells.sv
rtl/whiten/mtn_whiten_tree.sv
rtl/whiten/mtn_whiten_acc.sv
rtl/whiten/mtn_whiten_bound.sv
rtl/whiten/mtn_whiten_norms.sv
rtl/whiten/mtn_whiten.sv
