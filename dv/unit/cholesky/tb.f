+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_lut_pkg.sv
-f rtl/cholesky/cholesky.f
dv/unit/cholesky/tb_cholesky.sv
