# ASAP7 units: picoseconds
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk]

# The command comes from a flop of bfs_top or of a bus stage. It leaves
# bfs_top within 600 ps of the clock and takes at most 200 ps of wire, so it
# arrives by 800 ps. Without bus stages it comes straight from bfs_top's
# command register, which is why the collars then sit beside it.
set bus_leave 600
set bus_arrive 800
set_input_delay -clock clk -max $bus_arrive [get_ports cmd_i*]
set_input_delay -clock clk -min 50 [get_ports cmd_i*]

# The chain input feeds only the chain stage, so the wire from the previous
# collar may take 1,200 ps.
set_input_delay -clock clk -max [expr {$bus_leave + 1200}] [get_ports chain_i]
set_input_delay -clock clk -min 50 [get_ports chain_i]

# The memory's read data arrives 1,000 ps after the clock. The platform's own
# memory models give 218 ps for 2,048 words of 39 bits, and a 65,536-word
# macro has 32 times the rows behind banked decoders and longer bit lines.
set_input_delay -clock clk -max 1000 [get_ports mem_rdata_i*]
set_input_delay -clock clk -min 50 [get_ports mem_rdata_i*]

# The memory's inputs have 50 ps of setup and of hold in the platform's
# models. The setup is taken at 200 ps for the larger macro and the wire to
# its pins, and the hold is kept at 50 ps.
set memory_inputs [get_ports {mem_en_o mem_write_o mem_addr_o* mem_wdata_o* repair_o*}]
set_output_delay -clock clk -max 200 $memory_inputs
set_output_delay -clock clk -min -50 $memory_inputs

# The return and the chain output leave from flops on the same budget, and
# the next flop takes them 50 ps after the clock at the earliest.
set_output_delay -clock clk -max [expr {$clk_period - $bus_leave}] [get_ports {ret_o* chain_o}]
set_output_delay -clock clk -min -50 [get_ports {ret_o* chain_o}]

# the functional port faces the core's logic, with the block's own port budget
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] [get_ports {func_en_i func_write_i func_addr_i* func_wdata_i*}]
set_input_delay -clock clk -min 50 [get_ports {func_en_i func_write_i func_addr_i* func_wdata_i*}]
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] [get_ports func_rdata_o*]
set_output_delay -clock clk -min 50 [get_ports func_rdata_o*]

# port loads and slews
# As in the block's constraints, an output drives the longest unrepeated wire
# that its table entry allows, at 0.173 fF per um of the platform's signal
# routing plus a 0.52 fF flop pin. That is 54 fF for 200 ps (307 um), and
# 131 fF for the 1,200 ps that chain_o may take to the next collar (751 um).
# The memory's pins take the 200 ps figure as well.
set_load 54 [all_outputs]
set_load 131 [get_ports chain_o]

# Inputs but the clock arrive from a BUFx4f over such a wire, 200 ps of
# transition at the slow corner and 70 ps at the fast one.
set driven_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_transition -max 200 $driven_inputs
set_input_transition -min 70 $driven_inputs

# rst_n is the raw system reset, as bfs_top takes it. Its release needs no
# recovery or removal margin here, because the command stays zero while
# bfs_top's own release synchronizer runs, so every flop loads its reset
# value on whichever edge it leaves reset, and the return register only
# computes its status again. The integrator bounds the release skew to the
# collars instead. Its delays are those of bfs_top's pin, so that every port
# has both, and the false path leaves them unused.
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
