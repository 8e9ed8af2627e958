+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_lut_pkg.sv
rtl/pkg/mtn_round_pkg.sv
rtl/common/mtn_fifo.sv
rtl/common/mtn_ram_1r1w.sv
rtl/common/mtn_layer_shift.sv
rtl/common/mtn_noise_term.sv
rtl/demapper/mtn_recip.sv
-f rtl/neumann/neumann.f
