+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_lut_pkg.sv
rtl/pkg/mtn_round_pkg.sv
rtl/pkg/mtn_soft_lut_pkg.sv
rtl/common/mtn_fifo.sv
rtl/common/mtn_ram_1r1w.sv
rtl/cholesky/mtn_chol_pkg.sv
rtl/cholesky/mtn_chol_root.sv
rtl/demapper/mtn_recip.sv
-f rtl/soft_mapper/soft_mapper.f
