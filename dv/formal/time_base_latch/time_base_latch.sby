# Latch requests of the time base, by induction, with DFE strobes at most 12
# clocks apart.
[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D BUL_SYNTH -D FORMAL -I rtl/common rtl/pkg/bul_pkg.sv rtl/common/bul_sync.sv rtl/track/bul_time_base.sv bul_time_base_latch_check.sv formal_time_base_latch.sv --top formal_time_base_latch
prep -top formal_time_base_latch
async2sync

[files]
rtl/common/bul_assert.svh rtl/common/bul_assert.svh
rtl/pkg/bul_pkg.sv rtl/pkg/bul_pkg.sv
rtl/common/bul_sync.sv rtl/common/bul_sync.sv
rtl/track/bul_time_base.sv rtl/track/bul_time_base.sv
bul_time_base_latch_check.sv dv/sva/bul_time_base_latch_check.sv
formal_time_base_latch.sv dv/formal/time_base_latch/formal_time_base_latch.sv
