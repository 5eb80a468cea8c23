# Bulrush-GPS timing constraints

set clk_period 10.18
set clk_name clk_i

create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks $clk_name]

# Reset is released through the reset synchronizer
set_false_path -from [get_ports rst_ni]

# The time mark enters through a two-flop synchronizer
set_false_path -from [get_ports time_mark_i]

# Separate minimum and maximum delays on the other ports
set data_inputs [all_inputs]
foreach port_name {clk_i rst_ni time_mark_i} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports $port_name]]
}
set_input_delay -max [expr {0.40 * $clk_period}] -clock $clk_name $data_inputs
set_input_delay -min 0.20 -clock $clk_name $data_inputs
set_output_delay -max [expr {0.40 * $clk_period}] -clock $clk_name [all_outputs]
set_output_delay -min 0.20 -clock $clk_name [all_outputs]
set_load 0.01 [all_outputs]
