+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/common/mtn_fifo.sv
-f rtl/apply/apply.f
