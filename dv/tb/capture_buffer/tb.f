+incdir+rtl/common
rtl/pkg/bul_pkg.sv
rtl/common/bul_sram_1p.sv
rtl/acq/bul_capture_buffer_queue.sv
rtl/acq/bul_capture_buffer_fetch.sv
rtl/acq/bul_capture_buffer_read_port.sv
rtl/acq/bul_capture_buffer_dma_port.sv
rtl/acq/bul_capture_buffer_regions.sv
rtl/acq/bul_capture_buffer.sv
dv/tb/capture_buffer/tb_capture_buffer.sv
