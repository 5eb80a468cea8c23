+incdir+rtl/common
+incdir+dv/tb/search_scheduler
rtl/pkg/bul_pkg.sv
rtl/acq/bul_search_scheduler_pkg.sv
rtl/common/bul_sram_1p.sv
rtl/acq/bul_search_scheduler_queue.sv
rtl/acq/bul_search_scheduler_databits.sv
rtl/acq/bul_search_scheduler_planner.sv
rtl/acq/bul_search_scheduler_sums.sv
rtl/acq/bul_search_scheduler_issue.sv
rtl/acq/bul_search_scheduler_results.sv
rtl/acq/bul_search_scheduler_output.sv
rtl/acq/bul_search_scheduler_control.sv
rtl/acq/bul_search_power_scale.sv
rtl/acq/bul_search_scheduler_candidates.sv
rtl/acq/bul_search_scheduler_verify.sv
rtl/acq/bul_search_leak_doppler.sv
rtl/acq/bul_search_leak_subbins.sv
rtl/acq/bul_search_leak_tracked.sv
rtl/acq/bul_search_leak_results.sv
rtl/acq/bul_search_leak_measure.sv
rtl/acq/bul_search_leak_source.sv
rtl/acq/bul_search_leak_issue.sv
rtl/acq/bul_search_leak_check.sv
rtl/acq/bul_search_leak_latch.sv
rtl/acq/bul_search_scheduler_handoff.sv
rtl/acq/bul_search_scheduler.sv
dv/tb/search_scheduler/tb_search_scheduler_ref.sv
dv/tb/search_scheduler/tb_search_scheduler.sv
