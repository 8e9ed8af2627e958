+define+MTN_RAM_MACROS
dv/macros/fakeregfile_64x64.sv
+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/pkg/mtn_round_pkg.sv
rtl/common/mtn_fifo.sv
rtl/common/mtn_ram_1r1w.sv
-f rtl/whiten/whiten.f
dv/unit/whiten/tb_whiten.sv
-f formal/linv_bind.f
