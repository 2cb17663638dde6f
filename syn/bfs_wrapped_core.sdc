# ASAP7 units: picoseconds
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk]

set core_inputs [all_inputs]
foreach name {clk rst_n} {
  set core_inputs [lsearch -inline -all -not -exact $core_inputs [get_ports $name]]
}
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] $core_inputs
set_input_delay -clock clk -min 50 $core_inputs
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
set_false_path -from [get_ports rst_n]
