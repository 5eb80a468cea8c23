`verilator_config
// Count lines and branches of the RTL only. The cover points of the testbench
// are user coverage and stay on.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
