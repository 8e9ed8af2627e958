+define+MTN_RAM_MACROS
dv/macros/fakeregfile_64x64.sv
+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_lut_pkg.sv
rtl/pkg/mtn_round_pkg.sv
rtl/cholesky/mtn_chol_pkg.sv
rtl/cholesky/mtn_chol_root.sv
rtl/common/mtn_fifo.sv
rtl/common/mtn_ram_1r1w.sv
-f rtl/covariance/covariance.f
dv/unit/covariance/tb_covariance.sv
-f formal/linv_bind.f
