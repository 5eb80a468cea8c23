[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D BUL_SYNTH -I rtl/common rtl/pkg/bul_pkg.sv rtl/track/bul_loop_dump_queue.sv formal_loop_dump_queue.sv --top formal_loop_dump_queue
prep -top formal_loop_dump_queue
async2sync

[files]
rtl/common/bul_assert.svh rtl/common/bul_assert.svh
rtl/pkg/bul_pkg.sv rtl/pkg/bul_pkg.sv
rtl/track/bul_loop_dump_queue.sv rtl/track/bul_loop_dump_queue.sv
formal_loop_dump_queue.sv dv/formal/loop_dump_queue/formal_loop_dump_queue.sv
