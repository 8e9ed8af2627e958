-f rtl/mtn_mimo.f
-f formal/linv_bind.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/mtn_tb_pkg.sv
dv/tb/mtn_ports_if.sv
dv/tb/mtn_apb_bfm.sv
dv/tb/mtn_axi_rd_port.sv
dv/tb/mtn_axi_mem.sv
dv/tb/mtn_tracker.sv
dv/tb/mtn_coverage.sv
dv/tb/tb_top.sv
