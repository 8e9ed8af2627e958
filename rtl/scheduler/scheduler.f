rtl/scheduler/mtn_sched_pkg.sv
rtl/scheduler/mtn_job_queue.sv
rtl/scheduler/mtn_desc_check.sv
rtl/scheduler/mtn_job_geometry.sv
rtl/scheduler/mtn_scheduler.sv
