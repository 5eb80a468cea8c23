[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D BUL_SYNTH -I rtl/common rtl/pkg/bul_pkg.sv rtl/host/bul_host_bank_pkg.sv formal_sram_1p.sv rtl/host/bul_host_chan_banks.sv formal_host_banks.sv --top formal_host_banks
prep -top formal_host_banks
async2sync

[files]
rtl/common/bul_assert.svh rtl/common/bul_assert.svh
rtl/pkg/bul_pkg.sv rtl/pkg/bul_pkg.sv
rtl/host/bul_host_bank_pkg.sv rtl/host/bul_host_bank_pkg.sv
rtl/host/bul_host_chan_banks.sv rtl/host/bul_host_chan_banks.sv
formal_sram_1p.sv dv/formal/host_banks/formal_sram_1p.sv
formal_host_banks.sv dv/formal/host_banks/formal_host_banks.sv
