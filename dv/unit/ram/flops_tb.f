+incdir+rtl/common
rtl/common/mtn_ram_1r1w.sv
dv/unit/ram/ram_tb_pkg.sv
dv/unit/ram/ram_check.sv
dv/unit/ram/tb_ram.sv
