+incdir+rtl/common
rtl/pkg/bul_pkg.sv
rtl/acq/bul_acq_resampler.sv
dv/tb/acq_resampler/tb_acq_resampler.sv
