[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D BUL_SYNTH -I rtl/common rtl/pkg/bul_pkg.sv rtl/acq/bul_capture_buffer_regions.sv formal_capture_regions.sv --top formal_capture_regions
prep -top formal_capture_regions
async2sync

[files]
rtl/common/bul_assert.svh rtl/common/bul_assert.svh
rtl/pkg/bul_pkg.sv rtl/pkg/bul_pkg.sv
rtl/acq/bul_capture_buffer_regions.sv rtl/acq/bul_capture_buffer_regions.sv
formal_capture_regions.sv dv/formal/capture_regions/formal_capture_regions.sv
