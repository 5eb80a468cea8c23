+incdir+rtl/common
rtl/pkg/bul_pkg.sv
rtl/common/bul_sync.sv
rtl/track/bul_time_base.sv
dv/tb/time_base/tb_time_base.sv
dv/sva/bul_time_base_latch_check.sv
dv/sva/bul_time_base_latch_bind.sv
