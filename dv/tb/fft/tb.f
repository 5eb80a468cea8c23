+incdir+rtl/common
+incdir+dv/tb/fft
rtl/pkg/bul_pkg.sv
rtl/common/bul_sram_2p.sv
rtl/acq/bul_fft_twiddle_rom.sv
rtl/acq/bul_fft_twiddle.sv
rtl/acq/bul_fft_rotate.sv
rtl/acq/bul_fft_stage.sv
rtl/acq/bul_fft.sv
dv/tb/fft/tb_fft.sv
