# Sign-off figures of a routed block, read by syn/pnr_report.py

set report_name $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_name w]
set block [ord::get_db_block]

# Cells and area
# Fill, tap and end cap cells are counted apart from the logic.
set um2 [expr {double([$block getDbUnitsPerMicron]) ** 2}]
set logic_cells 0
set logic_area 0.0
set physical_cells 0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * double([$master getHeight]) / $um2}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isFiller] || [$master isEndCap]
            || [string match "*TAP*" [$master getType]]} {
    incr physical_cells
  } else {
    incr logic_cells
    set logic_area [expr {$logic_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {[$die dx] * double([$die dy]) / $um2}]
puts $report "cells $logic_cells"
puts $report [format "cell_area %.1f" $logic_area]
puts $report "macros $macros"
puts $report [format "macro_area %.1f" $macro_area]
puts $report "physical_cells $physical_cells"
puts $report [format "die_area %.1f" $die_area]

# Routed nets
# A signal net with two or more pins must carry wire, so every net that
# lacks it is listed.
set nets 0
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  } else {
    lappend unrouted [$net getName]
  }
}
puts $report "nets $nets"
puts $report "routed_nets $routed"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted $name"
}

# Slack at each corner
# The worst path of each check, the number of endpoints with negative slack,
# and the worst 50 of them with their start points.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -corner $corner -path_delay $delay \
                 -sort_by_slack -group_path_count 1]
    if {[llength $worst] == 0} {
      puts $report "slack $corner $check none"
      continue
    }
    set path [lindex $worst 0]
    puts $report [format "slack %s %s %.1f" $corner $check \
                    [get_property $path slack]]

    set failing {}
    foreach path [find_timing_paths -corner $corner -path_delay $delay \
                    -sort_by_slack -slack_max 0 -group_path_count 1000000 \
                    -endpoint_path_count 1] {
      if {[get_property $path slack] < 0} {
        lappend failing $path
      }
    }
    puts $report "failing_endpoints $corner $check [llength $failing]"
    foreach path [lrange $failing 0 49] {
      set slack [get_property $path slack]
      puts $report [format "failing %s %s %.1f %s %s" $corner $check $slack \
                      [get_full_name [get_property $path startpoint]] \
                      [get_full_name [get_property $path endpoint]]]
    }
  }
}

puts $report "end"
close $report
puts "Sign-off figures written to $report_name"
