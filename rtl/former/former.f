rtl/former/mtn_former_pkg.sv
rtl/former/mtn_cmac.sv
rtl/former/mtn_tri_engine.sv
rtl/former/mtn_noise_scale.sv
rtl/former/mtn_t_rows.sv
rtl/former/mtn_x_rows.sv
rtl/former/mtn_g_store.sv
rtl/former/mtn_tri_stage.sv
rtl/former/mtn_group_slots.sv
rtl/former/mtn_product_stage.sv
rtl/former/mtn_former.sv
