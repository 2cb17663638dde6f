# ASAP7 units: picoseconds
set clk_period 2222
set tck_period 20000

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]
set_clock_groups -asynchronous -group {clk} -group {tck}

set clk_inputs [all_inputs]
foreach name {clk tck tms tdi trst_n rst_n} {
  set clk_inputs [lsearch -inline -all -not -exact $clk_inputs [get_ports $name]]
}
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] $clk_inputs
set_input_delay -clock clk -min 50 $clk_inputs
set clk_outputs [get_ports {alarm_o irq_o scan_out* scan_strobe chain_in* core_* quiesce_req pready prdata* pslverr otp_req_valid otp_req_write otp_req_addr* otp_req_wdata* entropy_ready}]
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] $clk_outputs
set_output_delay -clock clk -min 50 $clk_outputs

set_input_delay -clock tck -max [expr {0.3 * $tck_period}] [get_ports {tms tdi}]
set_input_delay -clock tck -min 500 [get_ports {tms tdi}]
set_output_delay -clock tck -max [expr {0.3 * $tck_period}] [get_ports {tdo tdo_oe}]
set_output_delay -clock tck -min 500 [get_ports {tdo tdo_oe}]

# rst_n is released through a synchronizer; trst_n resets the TAP directly,
# so its release is timed against tck for recovery and removal
set_false_path -from [get_ports rst_n]
set_input_delay -clock tck -max [expr {0.3 * $tck_period}] [get_ports trst_n]
set_input_delay -clock tck -min 500 [get_ports trst_n]
