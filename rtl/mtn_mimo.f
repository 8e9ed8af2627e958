+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_lut_pkg.sv
rtl/pkg/mtn_round_pkg.sv
rtl/common/mtn_fifo.sv
rtl/common/mtn_ram_1r1w.sv
rtl/common/mtn_layer_shift.sv
rtl/common/mtn_noise_term.sv
-f rtl/registers/registers.f
-f rtl/scheduler/scheduler.f
-f rtl/dma/dma.f
-f rtl/gram/gram.f
-f rtl/monitor/monitor.f
-f rtl/neumann/neumann.f
-f rtl/cholesky/cholesky.f
-f rtl/former/former.f
-f rtl/apply/apply.f
-f rtl/demapper/demapper.f
-f rtl/normalizer/normalizer.f
-f rtl/covariance/covariance.f
-f rtl/whiten/whiten.f
rtl/top/mtn_mimo.sv
