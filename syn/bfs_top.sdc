# ASAP7 units: picoseconds
set clk_period 2222
set tck_period 20000

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# system ports
set clk_inputs [all_inputs]
foreach name {clk tck tms tdi trst_n rst_n} {
  set clk_inputs [lsearch -inline -all -not -exact $clk_inputs [get_ports $name]]
}
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] $clk_inputs
set_input_delay -clock clk -min 50 $clk_inputs
set clk_outputs [get_ports {
  alarm_o irq_o scan_out* scan_strobe quiesce_req pready prdata* pslverr
  otp_req_valid otp_req_write otp_req_addr* otp_req_wdata* entropy_ready
  puf_req_valid puf_req_addr*
  device_key_o* device_key_valid_o
}]
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] $clk_outputs
set_output_delay -clock clk -min 50 $clk_outputs

# The memory test bus runs between flops of this block and of a bus stage or
# a collar in one cycle, which without bus stages also holds the collar's
# compare and multiplexer and the memory's setup. Each signal leaves its block
# within 600 ps of the clock and arrives at the other by 800 ps, after at most
# 200 ps of wire, and the next flop takes it 50 ps after the clock at the
# earliest. These replace the port budget above.
set bus_leave 600
set bus_arrive 800
set_output_delay -clock clk -max [expr {$clk_period - $bus_leave}] [get_ports mbist_cmd*]
set_output_delay -clock clk -min -50 [get_ports mbist_cmd*]
set_input_delay -clock clk -max $bus_arrive [get_ports {mbist_ret* mbist_chain_ret}]
set_input_delay -clock clk -min 50 [get_ports {mbist_ret* mbist_chain_ret}]

# The core wrappers take the serial port, the override, the enables and the
# chain inputs from flops of this block by 800 ps, and the serial port returns
# from the last WIR flop of the last wrapper. These ports get the budget of
# the memory test bus, which the wrapper's own constraints assume. chain_out
# leaves a wrapper through its chain multiplexers within the wrapper's port
# budget, 0.6 of the period, and takes the same 200 ps of wire.
set wrapper_outputs [get_ports {
  wsp_wrstn wsp_select_wir wsp_shift wsp_capture wsp_update wsp_si
  core_wrap_flush core_scan_enable core_clock_enable* chain_in*
}]
set_output_delay -clock clk -max [expr {$clk_period - $bus_leave}] $wrapper_outputs
set_output_delay -clock clk -min -50 $wrapper_outputs
set_input_delay -clock clk -max $bus_arrive [get_ports wsp_so]
set_input_delay -clock clk -min 50 [get_ports wsp_so]
set_input_delay -clock clk -max [expr {0.6 * $clk_period + $bus_arrive - $bus_leave}] [get_ports chain_out*]
set_input_delay -clock clk -min 50 [get_ports chain_out*]

# tap ports
set_input_delay -clock tck -max [expr {0.3 * $tck_period}] [get_ports {tms tdi}]
set_input_delay -clock tck -min 500 [get_ports {tms tdi}]
set_output_delay -clock tck -max [expr {0.3 * $tck_period}] [get_ports {tdo tdo_oe}]
set_output_delay -clock tck -min 500 [get_ports {tdo tdo_oe}]

# resets
# rst_n reaches only the flops of its release synchronizer, and trst_n the tck
# flops and one restart flag below, so recovery and removal of both are timed
# against their own clock
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]
set_input_delay -clock tck -max [expr {0.3 * $tck_period}] [get_ports trst_n]
set_input_delay -clock tck -min 500 [get_ports trst_n]

# port loads and slews
# An output drives the longest wire that 200 ps can cross, which is 307 um of
# the platform's signal routing (0.0323 kohm and 0.173 fF per um in its
# setRC.tcl, with the 50% delay of a distributed RC line at 0.38 RC). That
# wire holds 53.1 fF, and the 0.52 fF D pin of a DFFHQNx1 at its end makes
# 54 fF. Outputs outside the bus table take the same load.
set wire_load 54
set_load $wire_load [all_outputs]

# Every input but the two clocks is driven over the same wire by a BUFx4f,
# whose transition tables give 196 ps into that load at the slow corner and
# 71 ps at the fast one. The resets take this slew like data, and the clock
# ports keep an ideal one because the clock tree starts at them.
set slew_max 200
set slew_min 70
set driven_inputs [all_inputs]
foreach name {clk tck} {
  set driven_inputs [lsearch -inline -all -not -exact $driven_inputs [get_ports $name]]
}
set_input_transition -max $slew_max $driven_inputs
set_input_transition -min $slew_min $driven_inputs

# crossings
# Every path into a synchronizer, and every payload and reset path of a
# handshake crossing, must settle within one clk period, the period of the
# faster destination. Bits launched together then reach their synchronizer
# within one sample of each other, and a payload has settled more than a
# destination period before its request has passed the two synchronizer
# flops. Clock latency is left out because the two trees are unrelated.
set crossing_delay $clk_period

# The crossing flops are picked by instance name. Each pattern must match at
# least one cell, so a rename in the RTL that leaves a pattern matching nothing
# stops synthesis and layout here instead of timing the path under the
# default rule.
proc crossing_cells {patterns} {
  set cells {}
  foreach pattern $patterns {
    set matched [get_cells -quiet $pattern]
    if {[llength $matched] == 0} {
      error "crossing constraint: pattern $pattern matches no cell"
    }
    set cells [concat $cells $matched]
  }
  return $cells
}

set tck_to_clk [crossing_cells {
  u_tap_reset_sync.meta_q*
  u_cmd_crossing.u_dst_sync.meta_q*
  u_cmd_crossing.payload_q*
  u_cmd_crossing.restart_q*
  u_snapshot_crossing.u_src_sync.meta_q*
}]
set clk_to_tck [crossing_cells {
  u_sys_ready_sync.meta_q*
  u_snapshot_crossing.u_dst_sync.meta_q*
  u_snapshot_crossing.payload_q*
  u_snapshot_crossing.restart_q*
  u_cmd_crossing.u_src_sync.meta_q*
}]
set_max_delay $crossing_delay -ignore_clock_latency -from [get_clocks tck] -to $tck_to_clk
set_min_delay 0 -ignore_clock_latency -from [get_clocks tck] -to $tck_to_clk
set_max_delay $crossing_delay -ignore_clock_latency -from [get_clocks clk] -to $clk_to_tck
set_min_delay 0 -ignore_clock_latency -from [get_clocks clk] -to $clk_to_tck

# The tck half of the command crossing is reset by trst_n and by the TAP
# reset flop together. That flop is held set by trst_n until the first tck
# edge after trst_n rises, so the release always comes from the flop, whose
# path is bounded above, and trst_n itself only ever asserts the restart flag.
set_false_path -from [get_ports trst_n] -to [get_clocks clk]
