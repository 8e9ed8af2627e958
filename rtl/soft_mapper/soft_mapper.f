rtl/soft_mapper/mtn_soft_pkg.sv
rtl/soft_mapper/mtn_soft_table.sv
rtl/soft_mapper/mtn_soft_unpack.sv
rtl/soft_mapper/mtn_soft_lookup.sv
rtl/soft_mapper/mtn_soft_step.sv
rtl/soft_mapper/mtn_soft_coord.sv
rtl/soft_mapper/mtn_soft_layer.sv
rtl/soft_mapper/mtn_soft_moments.sv
rtl/soft_mapper/mtn_soft_accum.sv
rtl/soft_mapper/mtn_soft_const.sv
rtl/soft_mapper/mtn_soft_store.sv
rtl/soft_mapper/mtn_soft_fifo.sv
rtl/soft_mapper/mtn_soft_mapper.sv
