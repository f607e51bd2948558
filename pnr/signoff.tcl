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

# CLOCK LATENCY
# Earliest and latest arrival of each clock at the register clock pins, which
# the port budget of each block takes as the far side's tree.
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    sta::redirect_string_begin
    report_clock_latency -clock $clock -corner $corner_name -digits 1
    set latency_text [sta::redirect_string_end]
    if {[regexp {\n\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\n} $latency_text -> earliest latest]} {
      puts $signoff_file "latency $corner_name $clock_name $earliest $latest"
    } else {
      puts $signoff_file "latency $corner_name $clock_name none none"
    }
  }
}

# PORT HOLD AT EACH CORNER'S OWN BUDGET
# One constraint file serves both corners, so it gives the inputs their
# slow-corner minimum delay and the outputs their fast-corner one, each of
# which flatters the other corner (the block's SDC, "PORT BUDGET"). The ports
# are timed here again with the minimum delays of each corner, read from
# the constraint file's own figures, from the flow's copy of it. Clock and
# port commands are stubs there. Clock DOMAIN_clk has its ports and delays in
# the variables DOMAIN_*.
set budget [interp create]
foreach command {create_clock set_false_path set_max_delay set_input_delay
                 set_output_delay get_ports get_clocks all_registers} {
  interp alias $budget $command {} concat
}
$budget eval [list source $::env(RESULTS_DIR)/1_2_yosys.sdc]
proc budget_value {budget name} {
  return [$budget eval [list set $name]]
}

proc worst_hold {corner_name args} {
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
proc port_inputs {budget domain} {
  return [get_ports [concat [budget_value $budget ${domain}_input_ports] \
    [budget_value $budget ${domain}_async_ports]]]
}

proc port_outputs {budget domain} {
  return [get_ports [budget_value $budget ${domain}_output_ports]]
}

proc set_port_min_delays {budget domain in_min out_min} {
  set clock [get_clocks ${domain}_clk]
  set_input_delay -clock $clock -min $in_min [port_inputs $budget $domain]
  set_output_delay -clock $clock -min $out_min [port_outputs $budget $domain]
}

set domains {}
foreach clock [all_clocks] {
  regsub {_clk$} [get_name $clock] {} domain
  lappend domains $domain
}

foreach {corner_name speed} {WC slow BC fast} {
  foreach domain $domains {
    set_port_min_delays $budget $domain [budget_value $budget ${domain}_in_min_${speed}] \
      [budget_value $budget ${domain}_out_min_${speed}]
  }
  foreach domain $domains {
    set inputs [port_inputs $budget $domain]
    set outputs [port_outputs $budget $domain]
    puts $signoff_file "port_hold $corner_name ${domain}_clk inputs [worst_hold $corner_name -from $inputs]"
    puts $signoff_file "port_hold $corner_name ${domain}_clk outputs [worst_hold $corner_name -to $outputs]"
  }
}

# Back to the minimum delays of the constraint file.
foreach domain $domains {
  set_port_min_delays $budget $domain [budget_value $budget ${domain}_in_min] \
    [budget_value $budget ${domain}_out_min]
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
