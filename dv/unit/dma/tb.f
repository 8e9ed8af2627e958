+define+MTN_RAM_MACROS
dv/macros/fakeregfile_64x64.sv
+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/common/mtn_fifo.sv
rtl/common/mtn_ram_1r1w.sv
-f rtl/dma/dma.f
dv/unit/dma/dma_tb_pkg.sv
dv/unit/dma/dma_axi_read_slave.sv
dv/unit/dma/dma_axi_write_slave.sv
dv/unit/dma/tb.sv
