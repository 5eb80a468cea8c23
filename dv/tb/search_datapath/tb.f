+incdir+rtl/common
+incdir+dv/tb/fft
rtl/pkg/bul_pkg.sv
rtl/common/bul_sram_1p.sv
rtl/common/bul_sram_2p.sv
rtl/acq/bul_fft_twiddle_rom.sv
rtl/acq/bul_fft_twiddle.sv
rtl/acq/bul_fft_rotate.sv
rtl/acq/bul_fft_stage.sv
rtl/acq/bul_fft.sv
rtl/acq/bul_search_summing_lane.sv
rtl/acq/bul_search_summing_unit.sv
rtl/acq/bul_search_sum_store.sv
rtl/acq/bul_search_spectrum_store.sv
rtl/acq/bul_search_replica.sv
rtl/acq/bul_search_product_stage.sv
rtl/acq/bul_search_frame_queue.sv
rtl/acq/bul_search_frame_feed.sv
rtl/acq/bul_search_fft_sink.sv
rtl/acq/bul_search_power.sv
rtl/acq/bul_search_datapath.sv
rtl/acq/bul_nca_reciprocal.sv
rtl/acq/bul_nca_bin_result.sv
rtl/acq/bul_nca.sv
dv/tb/search_datapath/tb_search_datapath.sv
