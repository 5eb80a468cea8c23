# Dump intervals of any one slot of a lane, by induction. The code NCO sum
# and chip are cut points, so any sample of a running slot may be a code epoch.
[tasks]
prove

[options]
prove: mode prove
prove: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D BUL_SYNTH -D FORMAL -I rtl/common rtl/pkg/bul_pkg.sv rtl/track/bul_ca_gen.sv rtl/track/bul_corr_lane_accum.sv rtl/track/bul_corr_lane_epoch.sv rtl/track/bul_corr_lane_meas.sv rtl/track/bul_corr_lane_mix.sv rtl/track/bul_corr_lane_take.sv rtl/track/bul_corr_lane_updates.sv rtl/track/bul_corr_lane.sv bul_corr_lane_interval_check.sv formal_corr_lane_intervals.sv --top formal_corr_lane_intervals
prep -top formal_corr_lane_intervals
flatten
cutpoint formal_corr_lane_intervals/w:u_lane.s1_code_sum formal_corr_lane_intervals/w:u_lane.s1_chip
prep -top formal_corr_lane_intervals
async2sync

[files]
rtl/common/bul_assert.svh rtl/common/bul_assert.svh
rtl/pkg/bul_pkg.sv rtl/pkg/bul_pkg.sv
rtl/track/bul_ca_gen.sv rtl/track/bul_ca_gen.sv
rtl/track/bul_corr_lane_accum.sv rtl/track/bul_corr_lane_accum.sv
rtl/track/bul_corr_lane_epoch.sv rtl/track/bul_corr_lane_epoch.sv
rtl/track/bul_corr_lane_meas.sv rtl/track/bul_corr_lane_meas.sv
rtl/track/bul_corr_lane_mix.sv rtl/track/bul_corr_lane_mix.sv
rtl/track/bul_corr_lane_take.sv rtl/track/bul_corr_lane_take.sv
rtl/track/bul_corr_lane_updates.sv rtl/track/bul_corr_lane_updates.sv
rtl/track/bul_corr_lane.sv rtl/track/bul_corr_lane.sv
bul_corr_lane_interval_check.sv dv/sva/bul_corr_lane_interval_check.sv
formal_corr_lane_intervals.sv dv/formal/corr_lane_intervals/formal_corr_lane_intervals.sv
