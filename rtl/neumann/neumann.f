rtl/neumann/mtn_neumann_pkg.sv
rtl/neumann/mtn_neumann_load.sv
rtl/neumann/mtn_neumann_operands.sv
rtl/neumann/mtn_neumann_array.sv
rtl/neumann/mtn_neumann_series.sv
rtl/neumann/mtn_neumann_queue.sv
rtl/neumann/mtn_neumann_gain.sv
rtl/neumann/mtn_neumann.sv
