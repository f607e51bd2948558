set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# CELLS AND AREA
# Fillers, decaps and taps are left out. Hold repair names its buffers holdN.
set cells 0
set hold_buffers 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[is_physical_only_master $master] || ![has_signal_pins $master]} {
    continue
  }
  incr cells
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $signoff_file [format "cells %d" $cells]
puts $signoff_file [format "hold_buffers %d" $hold_buffers]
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

# PORT HOLD AT EACH CORNER'S OWN BUDGET
# One constraint file serves both corners, so it gives the inputs their
# slow-corner minimum delay and the outputs their fast-corner one, each of
# which flatters the other corner (syn/blt_top.sdc, "PORT BUDGET"). The ports
# are timed here again with the minimum delays of each corner, read from
# the constraint file's own figures. Clock and port commands are stubs there.
set sdc_file [file join [file dirname [file normalize [info script]]] .. syn blt_top.sdc]
set budget [interp create]
foreach command {create_clock set_false_path set_max_delay set_input_delay
                 set_output_delay get_ports get_clocks all_registers} {
  interp alias $budget $command {} concat
}
$budget eval [list source $sdc_file]
proc blt_budget_value {budget name} {
  return [$budget eval [list set $name]]
}

proc blt_worst_hold {corner_name args} {
  set paths [find_timing_paths -path_delay min -corner $corner_name {*}$args \
    -sort_by_slack -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  set worst {}
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  return [format "%.1f" $worst]
}

# Inputs with the asynchronous and static inputs, which take the same budget.
proc blt_port_inputs {budget domain} {
  return [get_ports [concat [blt_budget_value $budget ${domain}_input_ports] \
    [blt_budget_value $budget ${domain}_async_ports]]]
}

proc blt_port_outputs {budget domain} {
  return [get_ports [blt_budget_value $budget ${domain}_output_ports]]
}

proc blt_set_port_min_delays {budget domain in_min out_min} {
  set clock [get_clocks ${domain}_clk]
  set_input_delay -clock $clock -min $in_min [blt_port_inputs $budget $domain]
  set_output_delay -clock $clock -min $out_min [blt_port_outputs $budget $domain]
}

foreach {corner_name speed} {WC slow BC fast} {
  foreach domain {rx tx} {
    blt_set_port_min_delays $budget $domain [blt_budget_value $budget ${domain}_in_min_${speed}] \
      [blt_budget_value $budget ${domain}_out_min_${speed}]
  }
  foreach domain {rx tx} {
    set inputs [blt_port_inputs $budget $domain]
    set outputs [blt_port_outputs $budget $domain]
    puts $signoff_file "port_hold $corner_name ${domain}_clk inputs [blt_worst_hold $corner_name -from $inputs]"
    puts $signoff_file "port_hold $corner_name ${domain}_clk outputs [blt_worst_hold $corner_name -to $outputs]"
  }
}

# Back to the minimum delays of the constraint file.
foreach domain {rx tx} {
  blt_set_port_min_delays $budget $domain [blt_budget_value $budget ${domain}_in_min] \
    [blt_budget_value $budget ${domain}_out_min]
}
interp delete $budget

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
