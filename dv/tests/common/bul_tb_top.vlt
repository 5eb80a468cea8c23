`verilator_config
// Several harnesses write the shared device inputs, only the chosen one ever does
lint_off -rule MULTIDRIVEN -file "*/bul_tb_harness.sv"
