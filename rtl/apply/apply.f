rtl/apply/mtn_apply_pkg.sv
rtl/apply/mtn_filter_banks.sv
rtl/apply/mtn_re_assembly.sv
rtl/apply/mtn_adder_tree.sv
rtl/apply/mtn_mac_array.sv
rtl/apply/mtn_re_fifo.sv
rtl/apply/mtn_apply.sv
