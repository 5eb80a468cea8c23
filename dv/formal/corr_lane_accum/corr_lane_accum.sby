# Accumulators and dump register of any one slot, by induction. The products
# are cut points, so every pass adds an arbitrary product.
[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D BUL_SYNTH -D FORMAL -I rtl/common rtl/pkg/bul_pkg.sv rtl/track/bul_corr_lane_accum.sv bul_corr_lane_accum_check.sv formal_corr_lane_accum.sv --top formal_corr_lane_accum
prep -top formal_corr_lane_accum
flatten
cutpoint formal_corr_lane_accum/w:u_accum.accum_product_i_q formal_corr_lane_accum/w:u_accum.accum_product_q_q
prep -top formal_corr_lane_accum
async2sync

[files]
rtl/common/bul_assert.svh rtl/common/bul_assert.svh
rtl/pkg/bul_pkg.sv rtl/pkg/bul_pkg.sv
rtl/track/bul_corr_lane_accum.sv rtl/track/bul_corr_lane_accum.sv
bul_corr_lane_accum_check.sv dv/sva/bul_corr_lane_accum_check.sv
formal_corr_lane_accum.sv dv/formal/corr_lane_accum/formal_corr_lane_accum.sv
