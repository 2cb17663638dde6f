# synthesis of one unit that the integrator places outside the block, slow corner
# words: the output folder, the constraints, the top, its reset, its parameters as one list of
# NAME=VALUE, then the liberty files
set out [lindex $argv 0]
set sdc [lindex $argv 1]
set top [lindex $argv 2]
set reset [lindex $argv 3]
set parameters [lindex $argv 4]
set libs [lrange $argv 5 end]
set path_count 20

foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_reset_inputs [list $reset]
set_design_rules -same_polarity
set_thread_count 2

set overrides {}
foreach parameter $parameters {
  lappend overrides -parameter $parameter
}
read_rtl -top $top -define SYNTHESIS=1 {*}$overrides rtl/bfs_pkg.sv rtl/$top.sv
read_sdc $sdc
synthesize

write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
write_register_record -declared $out/registers.txt

# setup paths to data pins and to ports apart, since the paths that pass through the unit
# would fill the list
set ends(registers) {}
foreach pin [all_registers -clock clk -data_pins] {
  if {![regexp {/(SETN|RESETN)$} [get_full_name $pin]]} {
    lappend ends(registers) $pin
  }
}
set ends(ports) [all_outputs]
foreach group {registers ports} {
  report_checks -to $ends($group) -path_count $path_count > $out/paths_$group.txt
  report_checks -to $ends($group) -path_count 1000 -format end > $out/endpoints_$group.txt
}

set latches [all_registers -level_sensitive -cells]
set summary [open $out/summary.txt w]
set results [open $out/results.txt]
foreach line [split [read $results] \n] {
  if {[regexp {^(cells|registers|area|worst slack) } $line]} {
    puts $summary $line
  }
}
close $results
puts $summary "latches [llength $latches]"

set record [open $out/registers.txt]
foreach line [lrange [split [read $record] \n] 2 end] {
  set fields [split $line \t]
  if {[lindex $fields 1] eq "removed"} {
    puts $summary "  removed [lindex $fields 0] ([lindex $fields 5])"
  }
}
close $record

foreach group {registers ports} {
  set report [open $out/paths_$group.txt]
  puts $summary ""
  puts $summary "to $group"
  puts $summary [format "  %10s  %s" slack "start -> end"]
  foreach line [split [read $report] \n] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
    } elseif {[regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
      puts $summary [format "  %10.1f  %s -> %s" $slack $start $end]
    }
  }
  close $report
}
close $summary

if {[llength $latches] > 0} {
  puts stderr "ERROR: [llength $latches] latches in the netlist"
  exit 1
}
