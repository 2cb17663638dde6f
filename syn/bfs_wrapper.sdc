# ASAP7 units: picoseconds
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk]

# The wrapper serial port, the override, the enables and the chain inputs
# come from flops of bfs_top, and a core chain ends in a flop of the core.
# As for the memory test bus, each leaves its flop within 600 ps of the clock
# and takes at most 200 ps of wire, so it arrives by 800 ps. wsp_wrstn is
# one of them, so the release of the asynchronous reset is timed like data.
set flop_arrive 800
set flop_inputs [get_ports {
  wsp_wrstn wsp_select_wir wsp_shift wsp_capture wsp_update wsp_si
  core_wrap_flush scan_enable_i clock_enable_i* wpi_i* core_chain_out_i*
}]
set_input_delay -clock clk -max $flop_arrive $flop_inputs
set_input_delay -clock clk -min 50 $flop_inputs

# The functional inputs and every output keep the port budget of the block
# and of the sample core, 0.4 of the period outside the wrapper. A terminal
# that passes the wrapper therefore has 0.2 of the period for its
# multiplexer and the fan-out of the select.
set functional_inputs [get_ports {terminal_i* core_out_i*}]
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] $functional_inputs
set_input_delay -clock clk -min 50 $functional_inputs
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# wsp_so is the last flop of the WIR shift stage and feeds the next wrapper or
# the block, which take it by 800 ps, so it leaves within 600 ps. It and the
# chain outputs change no earlier than 50 ps after the clock, which the next
# flop assumes.
set flop_leave 600
set_output_delay -clock clk -max [expr {$clk_period - $flop_leave}] [get_ports wsp_so]
set_output_delay -clock clk -min -50 [get_ports {wsp_so wpo_o*}]

# port loads and slews
# As in the block's constraints, every output drives 54 fF (307 um of the
# platform's signal routing for 200 ps of wire, plus a flop pin), and every
# input but the clock arrives from a BUFx4f over such a wire, with 200 ps of
# transition at the slow corner and 70 ps at the fast one.
set_load 54 [all_outputs]
set driven_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_transition -max 200 $driven_inputs
set_input_transition -min 70 $driven_inputs
