+incdir+rtl/common
rtl/pkg/mtn_pkg.sv
rtl/common/mtn_fifo.sv
-f rtl/registers/registers.f
-f rtl/scheduler/scheduler.f
dv/unit/regs/tb_mtn_regs.sv
