set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_file w]

proc section {report title} {
  puts $report ""
  puts $report "== $title"
}

proc capture {script} {
  sta::redirect_string_begin
  set failed [catch {uplevel 1 $script} message]
  set text [sta::redirect_string_end]
  if {$failed} {
    error $message
  }
  return [string trim $text]
}

# cells and area
set physical_only [find_physical_only_masters]
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[lsearch -exact $physical_only [[$inst getMaster] getName]] < 0} {
    incr cells
  }
}
section $report "cells"
puts $report "cells $cells"
section $report "area"
puts $report [capture report_design_area]

# nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
section $report "routing"
puts $report "unrouted nets $unrouted"

# Slack per corner and capture clock. A path group holds the setup or hold
# checks, the recovery or removal checks, or the crossing bounds of that
# clock, and every group is listed. The worst path of each group is listed,
# then every failing end.
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    foreach {kind delay} {setup max hold min} {
      section $report "corner $corner clock $name $kind worst"
      puts $report [capture {
        report_checks -path_delay $delay -corner $corner -to $clock \
          -group_path_count 1 -endpoint_path_count 1 -format end
      }]
      section $report "corner $corner clock $name $kind failing"
      puts $report [capture {
        report_checks -path_delay $delay -corner $corner -to $clock \
          -group_path_count 100000 -endpoint_path_count 1 -slack_max 0 -format end
      }]
    }
  }
}

# A minimum and a maximum delay on every port but the clock sources and the
# supply pins, read back from the constraints as the layout holds them
set untimed_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend untimed_ports [get_full_name $source]
  }
}
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    lappend untimed_ports [$bterm getName]
  }
}
set written [file tempfile written_sdc]
close $written
write_sdc -no_timestamp $written_sdc
set written [open $written_sdc]
set text [string map [list "\\\n" " "] [read $written]]
close $written
file delete $written_sdc
array set delayed {}
foreach line [split $text \n] {
  if {![regexp {^set_(?:input|output)_delay .*\[get_ports \{([^\}]*)\}\]} $line -> names]} {
    continue
  }
  set kinds {}
  foreach kind {min max} {
    if {[regexp -- "-$kind\\M" $line]} {
      lappend kinds $kind
    }
  }
  if {$kinds eq {}} {
    set kinds {min max}
  }
  foreach name $names {
    foreach kind $kinds {
      set delayed($name,$kind) 1
    }
  }
}
set ports 0
set missing {}
array set with {min 0 max 0}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {[lsearch -exact $untimed_ports $name] >= 0} {
    continue
  }
  incr ports
  foreach kind {min max} {
    if {[info exists delayed($name,$kind)]} {
      incr with($kind)
    } else {
      lappend missing "missing $kind $name"
    }
  }
}
section $report "port delays"
puts $report "ports $ports with min $with(min) with max $with(max)"
foreach line $missing {
  puts $report $line
}

section $report "end"
close $report
