+incdir+rtl/common
rtl/pkg/bul_pkg.sv
rtl/acq/bul_search_scheduler_pkg.sv
rtl/common/bul_reset_sync.sv
rtl/common/bul_sram_1p.sv
rtl/common/bul_sram_2p.sv
rtl/common/bul_sync.sv
rtl/acq/bul_acq_resampler.sv
rtl/acq/bul_capture_buffer.sv
rtl/acq/bul_capture_buffer_dma_port.sv
rtl/acq/bul_capture_buffer_fetch.sv
rtl/acq/bul_capture_buffer_queue.sv
rtl/acq/bul_capture_buffer_read_port.sv
rtl/acq/bul_capture_buffer_regions.sv
rtl/acq/bul_fft.sv
rtl/acq/bul_fft_rotate.sv
rtl/acq/bul_fft_stage.sv
rtl/acq/bul_fft_twiddle.sv
rtl/acq/bul_fft_twiddle_rom.sv
rtl/acq/bul_nca.sv
rtl/acq/bul_nca_reciprocal.sv
rtl/acq/bul_search_power_scale.sv
rtl/acq/bul_nca_bin_result.sv
rtl/acq/bul_search_datapath.sv
rtl/acq/bul_search_fft_sink.sv
rtl/acq/bul_search_product_stage.sv
rtl/acq/bul_search_frame_queue.sv
rtl/acq/bul_search_frame_feed.sv
rtl/acq/bul_search_power.sv
rtl/acq/bul_search_replica.sv
rtl/acq/bul_search_scheduler.sv
rtl/acq/bul_search_scheduler_handoff.sv
rtl/acq/bul_search_scheduler_sums.sv
rtl/acq/bul_search_scheduler_issue.sv
rtl/acq/bul_search_scheduler_planner.sv
rtl/acq/bul_search_scheduler_queue.sv
rtl/acq/bul_search_scheduler_databits.sv
rtl/acq/bul_search_scheduler_results.sv
rtl/acq/bul_search_scheduler_output.sv
rtl/acq/bul_search_scheduler_control.sv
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
rtl/acq/bul_search_spectrum_store.sv
rtl/acq/bul_search_sum_store.sv
rtl/acq/bul_search_summing_lane.sv
rtl/acq/bul_search_summing_unit.sv
rtl/dfe/bul_dfe.sv
rtl/dfe/bul_dfe_nco_table.sv
rtl/dfe/bul_dfe_blanker.sv
rtl/dfe/bul_dfe_agc.sv
rtl/dfe/bul_dfe_notch.sv
rtl/dfe/bul_dfe_cordic.sv
rtl/host/bul_host_axi_arbiter.sv
rtl/host/bul_host_axil_slave.sv
rtl/host/bul_host_bank_pkg.sv
rtl/host/bul_host_bank_decode.sv
rtl/host/bul_host_chan_banks.sv
rtl/host/bul_host_banks.sv
rtl/host/bul_host_capture_out.sv
rtl/host/bul_host_search_banks.sv
rtl/host/bul_host_cmd_reader.sv
rtl/host/bul_host_if.sv
rtl/host/bul_host_manager.sv
rtl/host/bul_host_meas_packer.sv
rtl/host/bul_host_notch_bank.sv
rtl/host/bul_host_record_fifo.sv
rtl/host/bul_host_regs.sv
rtl/host/bul_host_ring_writer.sv
rtl/track/bul_ca_gen.sv
rtl/track/bul_corr_lane.sv
rtl/track/bul_corr_lane_accum.sv
rtl/track/bul_corr_lane_epoch.sv
rtl/track/bul_corr_lane_meas.sv
rtl/track/bul_corr_lane_mix.sv
rtl/track/bul_corr_lane_take.sv
rtl/track/bul_corr_lane_updates.sv
rtl/track/bul_loop_cn0.sv
rtl/track/bul_loop_cordic.sv
rtl/track/bul_loop_divider.sv
rtl/track/bul_loop_estimate.sv
rtl/track/bul_loop_dump_queue.sv
rtl/track/bul_loop_filter.sv
rtl/track/bul_loop_lock.sv
rtl/track/bul_loop_mode.sv
rtl/track/bul_loop_intake.sv
rtl/track/bul_loop_send.sv
rtl/track/bul_loop_processor.sv
rtl/track/bul_loop_record_fifo.sv
rtl/track/bul_loop_status.sv
rtl/track/bul_loop_sync.sv
rtl/track/bul_loop_update.sv
rtl/track/bul_time_base.sv
rtl/top/bul_baseband.sv
