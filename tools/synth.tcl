# Arguments: output folder, top, file list, constraints, clock-gate model, libraries
lassign $argv out_dir top file_list sdc_file gate_model
set libs [lrange $argv 5 end]

# SOURCES
# The clock-gate wrapper is swapped for the model on the library's cell. Top
# parameters of the list apply only when the top is built.
set includes {}
set parameters {}
set sources {}

proc read_list {path} {
  global includes parameters sources gate_model
  set list_file [open $path r]
  set lines [split [read $list_file] "\n"]
  close $list_file
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^\+incdir\+(.*?)\+?$} $line -> dir]} {
      lappend includes $dir
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_list $nested
    } elseif {[regexp {^-G\s*(\S+)$} $line -> setting]} {
      lappend parameters $setting
    } elseif {[file tail $line] eq "blt_clock_gate.v"} {
      lappend sources $gate_model
    } else {
      lappend sources $line
    }
  }
}

read_list $file_list

# LIBRARIES
set_thread_count 8
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# BUILD
set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
if {$top eq "blt_top"} {
  foreach setting $parameters {
    lappend read_options -parameter $setting
  }
}
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity
read_sdc $sdc_file
synthesize -stages $out_dir/$top.stages

write_netlist $out_dir/$top.v

# REPORTS
# Register data pins and clock-gate enables whose names begin with the prefix.
proc ends_named {prefix} {
  set ends {}
  foreach pin [concat [all_registers -data_pins] [get_pins -quiet *u_icg/ENA]] {
    if {[string match "${prefix}*" [get_full_name $pin]]} {
      lappend ends $pin
    }
  }
  return $ends
}

proc report_ends {title ends} {
  puts "=== $title"
  if {[llength $ends] == 0} {
    puts "no endpoints"
    return
  }
  report_checks -to $ends -digits 1
}

report_results
report_design_area

foreach clock [all_clocks] {
  puts "=== clock [get_name $clock]"
  report_checks -from $clock -digits 1
}

puts "=== outputs"
report_checks -to [all_outputs] -digits 1

if {$top eq "blt_top"} {
  set units {
    framer     {u_framer.}
    crossing   {u_bundle_launch. u_bundle_capture. u_rx_reset_sync. u_tx_reset_sync.
                u_cdr_lock_sync. u_link_fault_sync. u_tx_ready_sync. u_tx_mission_sync.}
    deframer   {u_deframer.}
    responder  {u_responder.}
    engine     {u_req_engine.}
    supervisor {u_supervisor. u_rx_glue.}
    registers  {u_regs.}
    eye        {u_eye_monitor.}
    climber    {u_hill_climber.}
  }
  foreach {unit prefixes} $units {
    set ends {}
    foreach prefix $prefixes {
      lappend ends {*}[ends_named $prefix]
    }
    report_ends "unit $unit" $ends
  }
}

puts "=== failing endpoints"
report_checks -slack_max 0 -path_count 200 -format end -digits 1

report_estimate
report_cell_usage
