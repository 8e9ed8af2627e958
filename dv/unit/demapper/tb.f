+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_lut_pkg.sv
rtl/common/mtn_fifo.sv
-f rtl/demapper/demapper.f
dv/unit/demapper/tb_demapper.sv
