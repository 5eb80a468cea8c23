+incdir+rtl/common
+incdir+dv/tb/loop_processor
rtl/pkg/bul_pkg.sv
rtl/common/bul_sram_2p.sv
rtl/track/bul_loop_dump_queue.sv
rtl/track/bul_loop_cordic.sv
rtl/track/bul_loop_divider.sv
rtl/track/bul_loop_estimate.sv
rtl/track/bul_loop_filter.sv
rtl/track/bul_loop_lock.sv
rtl/track/bul_loop_mode.sv
rtl/track/bul_loop_update.sv
rtl/track/bul_loop_cn0.sv
rtl/track/bul_loop_record_fifo.sv
rtl/track/bul_loop_status.sv
rtl/track/bul_loop_sync.sv
rtl/track/bul_loop_intake.sv
rtl/track/bul_loop_send.sv
rtl/track/bul_loop_processor.sv
dv/tb/loop_processor/tb_loop_processor.sv
