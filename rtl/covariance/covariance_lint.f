+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_lut_pkg.sv
rtl/common/mtn_ram_1r1w.sv
rtl/cholesky/mtn_chol_pkg.sv
rtl/cholesky/mtn_chol_root.sv
-f rtl/covariance/covariance.f
