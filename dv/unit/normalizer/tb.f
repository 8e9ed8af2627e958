+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_lut_pkg.sv
rtl/common/mtn_fifo.sv
rtl/cholesky/mtn_chol_pkg.sv
rtl/cholesky/mtn_chol_root.sv
rtl/demapper/mtn_recip.sv
-f rtl/normalizer/normalizer.f
dv/unit/normalizer/tb_normalizer.sv
