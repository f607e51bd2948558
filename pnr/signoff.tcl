set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# CELLS AND AREA
# Fillers, decaps and taps are left out.
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[is_physical_only_master $master] || ![has_signal_pins $master]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $signoff_file [format "cells %d" $cells]
puts $signoff_file [format "area_um2 %.1f" $cell_area]
puts $signoff_file [format "core_um2 %.1f" $core_area]
puts $signoff_file [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]

# WORST SLACK BY CORNER AND CLOCK
# Clocks are propagated by the flow before this runs. Slack is in ps.
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -corner $corner_name \
        -to $clock -sort_by_slack -group_path_count 1 -endpoint_path_count 1]
      if {[llength $ends] == 0} {
        puts $signoff_file "slack $corner_name $clock_name $check none"
      } else {
        set slack [get_property [lindex $ends 0] slack]
        puts $signoff_file [format "slack %s %s %s %.1f" $corner_name $clock_name $check $slack]
      }
    }
  }
}

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_file "unrouted_nets $unrouted"

close $signoff_file
