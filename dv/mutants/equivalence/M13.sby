[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D BUL_SYNTH -I @GOLD@/rtl/common @GOLD@/rtl/pkg/bul_pkg.sv @GOLD@/rtl/acq/bul_capture_buffer_fetch.sv --top bul_capture_buffer_fetch
rename bul_capture_buffer_fetch fetch_gold
read_slang -D BUL_SYNTH -I @GATE@/rtl/common @GATE@/rtl/pkg/bul_pkg.sv @GATE@/rtl/acq/bul_capture_buffer_fetch.sv --top bul_capture_buffer_fetch
rename bul_capture_buffer_fetch fetch_gate
write_verilog -noattr fetch_both.v
design -reset
read_slang -D BUL_SYNTH @GOLD@/rtl/pkg/bul_pkg.sv fetch_both.v @GOLD@/dv/mutants/equivalence/M13_miter.sv --top mutant_miter
prep -top mutant_miter
async2sync
