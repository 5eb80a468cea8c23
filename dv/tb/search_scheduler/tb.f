+incdir+rtl/common
rtl/pkg/bul_pkg.sv
rtl/acq/bul_search_scheduler_pkg.sv
rtl/acq/bul_search_scheduler_queue.sv
rtl/acq/bul_search_scheduler_planner.sv
rtl/acq/bul_search_scheduler_issue.sv
rtl/acq/bul_search_scheduler_results.sv
rtl/acq/bul_search_scheduler_handoff.sv
rtl/acq/bul_search_scheduler.sv
dv/tb/search_scheduler/tb_search_scheduler_ref.sv
dv/tb/search_scheduler/tb_search_scheduler.sv
