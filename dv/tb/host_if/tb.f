+incdir+rtl/common
rtl/pkg/bul_pkg.sv
rtl/common/bul_sram_1p.sv
rtl/host/bul_host_axil_slave.sv
rtl/host/bul_host_regs.sv
rtl/host/bul_host_bank_pkg.sv
rtl/host/bul_host_bank_decode.sv
rtl/host/bul_host_chan_banks.sv
rtl/host/bul_host_banks.sv
rtl/host/bul_host_search_banks.sv
rtl/host/bul_host_record_fifo.sv
rtl/host/bul_host_ring_writer.sv
rtl/host/bul_host_cmd_reader.sv
rtl/host/bul_host_meas_packer.sv
rtl/host/bul_host_notch_bank.sv
rtl/host/bul_host_capture_out.sv
rtl/host/bul_host_axi_arbiter.sv
rtl/host/bul_host_manager.sv
rtl/host/bul_host_if.sv
dv/tb/host_if/tb_host_if_axi_mem.sv
dv/tb/host_if/tb_host_if.sv
