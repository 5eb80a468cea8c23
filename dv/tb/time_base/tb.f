+incdir+rtl/common
rtl/pkg/bul_pkg.sv
rtl/common/bul_sync.sv
rtl/track/bul_time_base.sv
dv/tb/time_base/tb_time_base.sv
