# ASAP7 units: picoseconds
set clk_period 2222

create_clock -name clk -period $clk_period [get_ports clk]

# The command comes from the last command stage, which the integrator places
# beside the collars. That flop's clock-to-output is about 110 ps at the slow
# corner with a 6 fF load, and 290 ps are left for the wire and its repeaters.
set_input_delay -clock clk -max 400 [get_ports cmd_i*]
set_input_delay -clock clk -min 50 [get_ports cmd_i*]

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

# The return and the chain output leave from flops towards the first return
# stage or the next collar, and the functional port faces the core's logic.
# They take the budget of the block's own ports.
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] [get_ports {chain_i func_en_i func_write_i func_addr_i* func_wdata_i*}]
set_input_delay -clock clk -min 50 [get_ports {chain_i func_en_i func_write_i func_addr_i* func_wdata_i*}]
set_output_delay -clock clk -max [expr {0.4 * $clk_period}] [get_ports {ret_o* chain_o func_rdata_o*}]
set_output_delay -clock clk -min 50 [get_ports {ret_o* chain_o func_rdata_o*}]

# the system reset, released by the integrator's synchronizer on clk
set_input_delay -clock clk -max [expr {0.4 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]
