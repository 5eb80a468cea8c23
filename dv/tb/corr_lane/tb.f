+incdir+rtl/common
+incdir+dv/tb/corr_lane
rtl/pkg/bul_pkg.sv
rtl/track/bul_ca_gen.sv
rtl/track/bul_corr_lane_accum.sv
rtl/track/bul_corr_lane_epoch.sv
rtl/track/bul_corr_lane_meas.sv
rtl/track/bul_corr_lane_mix.sv
rtl/track/bul_corr_lane_take.sv
rtl/track/bul_corr_lane_updates.sv
rtl/track/bul_corr_lane.sv
dv/tb/corr_lane/tb_corr_lane.sv
dv/sva/bul_corr_lane_interval_check.sv
dv/sva/bul_corr_lane_interval_checks.sv
dv/sva/bul_corr_lane_accum_check.sv
dv/sva/bul_corr_lane_accum_checks.sv
