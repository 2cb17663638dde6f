# synthesis of the sample core for the stuck-at measurement
# words: the output folder, the constraints, then the liberty files
set out [lindex $argv 0]
set sdc [lindex $argv 1]
set libs [lrange $argv 2 end]

foreach lib $libs {
  read_liberty $lib
}
# the mapper ties two pins of one input group of these cells to a net, which leaves a redundant fault per tie
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* OA33* AO33* OA22* AO22* OA21* AO21* OA31* AO32*}
set_reset_inputs {rst_n}
set_design_rules -same_polarity
set_thread_count 2

# the fault-injection ports stay unconnected, as in a core without test bugs
read_rtl -top bfs_sample_core -define SYNTHESIS=1 -parameter FAULT_INJECTION=0 dv/core/bfs_sample_core.sv
read_sdc $sdc
synthesize

write_netlist $out/bfs_sample_core.v
report_cell_usage -flat > $out/cells.txt
