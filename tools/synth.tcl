# synthesis of bfs_top at the slow corner
# words: the build folder, then the liberty files (the first sets the units)
set out [lindex $argv 0]
set libs [lrange $argv 1 end]
set path_count 20

foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_reset_inputs {rst_n trst_n}
set_design_rules -same_polarity
set_thread_count 2

set sources {}
set list [open rtl/bfs_top.f]
foreach line [split [read $list] \n] {
  set line [string trim [regsub {#.*} $line {}]]
  if {$line ne {}} {
    lappend sources $line
  }
}
close $list

read_rtl -top bfs_top {*}$sources
read_sdc syn/bfs_top.sdc

# the stages guide the equivalence check of the routed netlist
synthesize -stages $out/stages -removed $out/removed.txt

write_netlist $out/bfs_top.v
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
write_register_record -declared $out/registers.txt

# setup paths per clock, to data pins and ports only
# resets are unbuffered before placement, so recovery is left to layout
set tck_ports [get_ports {tdo tdo_oe}]
set clk_ports [all_outputs]
foreach port $tck_ports {
  set clk_ports [lsearch -inline -all -not -exact $clk_ports $port]
}
foreach clock {clk tck} {
  set ends($clock) {}
  foreach pin [all_registers -clock $clock -data_pins] {
    if {![regexp {/(SETN|RESETN)$} [get_full_name $pin]]} {
      lappend ends($clock) $pin
    }
  }
}
set ends(clk) [concat $ends(clk) $clk_ports]
set ends(tck) [concat $ends(tck) $tck_ports]
foreach clock {clk tck} {
  report_checks -to $ends($clock) -path_count $path_count > $out/paths_$clock.txt
  report_checks -to $ends($clock) -path_count 1000 -format end > $out/endpoints_$clock.txt
}

# summary: cells, latches, and per clock the worst paths with their depth
set latches [all_registers -level_sensitive -cells]
set summary [open $out/summary.txt w]
set results [open $out/results.txt]
foreach line [split [read $results] \n] {
  if {[regexp {^(cells|registers|area) } $line]} {
    puts $summary $line
  }
}
close $results
puts $summary "latches [llength $latches]"
foreach cell $latches {
  puts $summary "  latch [get_full_name $cell]"
}

# register bits removed as constants
set record [open $out/registers.txt]
set constants {}
foreach line [lrange [split [read $record] \n] 1 end] {
  set fields [split $line \t]
  if {[lindex $fields 1] eq "removed" && [regexp {constant} [lindex $fields 5]]} {
    lappend constants "[lindex $fields 0] ([lindex $fields 5])"
  }
}
close $record
puts $summary "constant register bits [llength $constants]"
foreach bit $constants {
  puts $summary "  constant $bit"
}
foreach clock {clk tck} {
  set report [open $out/paths_$clock.txt]
  set rows {}
  set depth 0
  foreach line [split [read $report] \n] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      set depth 0
    } elseif {[regexp {^Startpoint ([^,[:space:]]+)} $line -> start]} {
      # the launching register's own clock-to-output arc is no logic level
      if {[string match */* $start]} {
        set depth -1
      }
    } elseif {[regexp { -> \S+ \(} $line]} {
      incr depth
    } elseif {[regexp -nocase {slack \((met|violated)\)} $line]} {
      lappend rows [list $slack $depth $start $end]
    }
  }
  close $report
  if {[llength $rows] == 0} {
    puts $summary "$clock: no timed path"
    continue
  }
  puts $summary ""
  puts $summary "$clock worst slack [lindex $rows 0 0] ps"
  puts $summary [format "  %10s %5s  %s" slack depth "start -> end"]
  foreach row $rows {
    lassign $row slack depth start end
    puts $summary [format "  %10.1f %5d  %s -> %s" $slack $depth $start $end]
  }
}
close $summary

if {[llength $latches] > 0} {
  puts stderr "ERROR: [llength $latches] latches in the netlist"
  exit 1
}
