`verilator_config
// Waivers for verilator -Wall, each with its reason

// The assertion macros disable their checks with the asynchronous reset,
// which Verilator reports as a reset net also used synchronously. Assertions
// are not synthesized, so the mix never reaches the netlist.
lint_off -rule SYNCASYNCNET

// The package holds constants for every unit, and a build of one unit uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*/bul_pkg.sv"
