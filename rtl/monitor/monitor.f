rtl/monitor/mtn_monitor_phi.sv
rtl/monitor/mtn_monitor.sv
