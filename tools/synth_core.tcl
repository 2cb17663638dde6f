# synthesis of core 0 of the default core complex, wrapper and sample core, for the stuck-at measurement
# words: the output folder, the constraints, then the liberty files
set out [lindex $argv 0]
set sdc [lindex $argv 1]
set libs [lrange $argv 2 end]

foreach lib $libs {
  read_liberty $lib
}
# the mapper ties two pins of one input group of these cells to a net, which leaves a redundant fault per tie
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* OA33* AO33* OA22* AO22* OA21* AO21* OA31* AO32*}
set_reset_inputs {rst_n wsp_wrstn}
set_design_rules -same_polarity
set_thread_count 2

read_rtl -top bfs_wrapped_core -define SYNTHESIS=1 rtl/bfs_pkg.sv rtl/bfs_wrapper.sv dv/core/bfs_sample_core.sv \
  dv/faultsim/bfs_wrapped_core.sv
read_sdc $sdc
synthesize

write_netlist $out/bfs_wrapped_core.v
report_cell_usage -flat > $out/cells.txt
