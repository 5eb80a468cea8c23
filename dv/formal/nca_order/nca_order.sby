# Read-modify-write order of the accumulator for any one cell, bounded from
# reset. The banks are modelled by one watched word each, and the accepted
# samples are cut points, so any stream of pairs is covered. A value passes
# from its read to its last use in at most 11 clocks (two stages, at most
# three in the write queue, six in the forwarding history), so depth 16 holds
# every ordering of two samples of one cell within that span, after the
# clocks from reset that fill both write queues.
[tasks]
prove

[options]
prove: mode bmc
prove: depth 16

[engines]
smtbmc yices

[script]
read_slang -D BUL_SYNTH -D FORMAL -I rtl/common rtl/pkg/bul_pkg.sv formal_sram_word.sv rtl/acq/bul_nca_reciprocal.sv rtl/acq/bul_nca_bin_result.sv rtl/acq/bul_nca.sv formal_nca_order.sv --top formal_nca_order
prep -top formal_nca_order
flatten
cutpoint formal_nca_order/w:u_nca.sample_d formal_nca_order/w:u_nca.input_accept
prep -top formal_nca_order
async2sync

[files]
rtl/common/bul_assert.svh rtl/common/bul_assert.svh
rtl/pkg/bul_pkg.sv rtl/pkg/bul_pkg.sv
rtl/acq/bul_nca_reciprocal.sv rtl/acq/bul_nca_reciprocal.sv
rtl/acq/bul_nca_bin_result.sv rtl/acq/bul_nca_bin_result.sv
rtl/acq/bul_nca.sv rtl/acq/bul_nca.sv
formal_sram_word.sv dv/formal/nca_order/formal_sram_word.sv
formal_nca_order.sv dv/formal/nca_order/formal_nca_order.sv
