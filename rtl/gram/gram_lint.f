+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/common/mtn_fifo.sv
rtl/common/mtn_ram_1r1w.sv
-f rtl/gram/gram.f
