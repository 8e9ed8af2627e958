rtl/dma/mtn_dma_pkg.sv
rtl/dma/mtn_read_engine.sv
rtl/dma/mtn_sample_walker.sv
rtl/dma/mtn_estimate_walker.sv
rtl/dma/mtn_covariance_walker.sv
rtl/dma/mtn_write_engine.sv
rtl/dma/mtn_dma.sv
