# Bulrush-GPS timing constraints

set clk_period 10.18
set clk_name clk_i

create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks $clk_name]

# The time mark enters through a two-flop synchronizer
set_false_path -from [get_ports time_mark_i]

# Only the whole design takes rst_ni into the reset synchronizer, and only
# that asynchronous path is cut. A unit's rst_ni comes from the synchronizer's
# output register, so it is timed as a data input and recovery and removal are
# checked at every reset pin of the unit. The design name tells the two apart,
# because synthesis flattens the synchronizer into bul_baseband.
set whole_design [expr {[current_design] eq "bul_baseband"}]
set untimed_inputs {clk_i time_mark_i}
if {$whole_design} {
  set reset_sync_cells {}
  foreach register [all_registers -cells] {
    if {[string match *u_reset_sync* [get_full_name $register]]} {
      lappend reset_sync_cells $register
    }
  }
  if {[llength $reset_sync_cells] == 0} {
    error "constraint.sdc: no reset synchronizer cells in [current_design]"
  }
  set_false_path -from [get_ports rst_ni] -to $reset_sync_cells
  lappend untimed_inputs rst_ni
}

set data_inputs [all_inputs]
foreach port_name $untimed_inputs {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports $port_name]]
}

# Port budgets. The same constraints serve the whole design and each unit
# alone, and a unit's data ports face registers in its neighbours. The
# neighbour and the wire between take 40% of the period, so a unit keeps 60%
# for its own side of a port path. Two units that both spend their 60% on one
# path miss, so such a path must be registered on one side, which only the
# whole-design timing shows. For hold, a neighbour's register changes its
# output no earlier than its fast-corner clock-to-output delay, 0.10 ns, so an
# input is held that long and an output must keep its old value for as long.
set port_budget_max [expr {0.40 * $clk_period}]
set port_hold_min 0.10

# A neighbour's registers hang on the same balanced clock tree, so the port
# delays count from the clock at a register of this design, not from the clock
# port. Before the tree is built that clock is ideal and the reference changes
# nothing. After it, an input no longer appears a whole insertion delay early.
set port_clock_pin [lindex [all_registers -clock_pins -edge_triggered] 0]

set_input_delay -max $port_budget_max -clock $clk_name -reference_pin $port_clock_pin \
  $data_inputs
set_input_delay -min $port_hold_min -clock $clk_name -reference_pin $port_clock_pin \
  $data_inputs
set_output_delay -max $port_budget_max -clock $clk_name -reference_pin $port_clock_pin \
  [all_outputs]
set_output_delay -min [expr {-$port_hold_min}] -clock $clk_name \
  -reference_pin $port_clock_pin [all_outputs]
set_load 0.01 [all_outputs]
