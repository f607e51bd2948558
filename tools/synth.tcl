# Arguments: output folder, top, file list, constraints, clock-gate model, libraries
# The top word is the module name, optionally followed by NAME=VALUE
# parameter settings in the same word ("beq_mlsd LANES=16").
lassign $argv out_dir top_spec file_list sdc_file gate_model
set libs [lrange $argv 5 end]
set top [lindex $top_spec 0]
set top_parameters [lrange $top_spec 1 end]

# SOURCES
# The clock-gate wrapper is swapped for the model on the library's cell. The
# parameters of a list are build options of a block's top level (a module
# named *_top), so they apply only when such a top is built. Settings in the
# top word come after them and win.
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
if {[string match "*_top" $top]} {
  foreach setting $parameters {
    lappend read_options -parameter $setting
  }
}
foreach setting $top_parameters {
  lappend read_options -parameter $setting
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

# Registers whose names begin with one of the prefixes.
proc ends_named_registers {prefixes} {
  set found {}
  foreach cell [all_registers] {
    set name [get_full_name $cell]
    foreach prefix $prefixes {
      if {[string match "${prefix}*" $name]} {
        lappend found $cell
        break
      }
    }
  }
  return $found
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

set unit_prefixes {
  blt_top {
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
  beq_top {
    ffe        {u_ffe.}
    dfe        {u_dfe.}
    mlsd       {g_mlsd.u_mlsd.}
    out        {u_out.}
    adapt      {u_adapt.}
    monitor    {u_monitor.}
    registers  {u_regs. u_reset_sync.}
  }
}

if {[dict exists $unit_prefixes $top]} {
  foreach {unit prefixes} [dict get $unit_prefixes $top] {
    set ends {}
    foreach prefix $prefixes {
      lappend ends {*}[ends_named $prefix]
    }
    puts "=== unit $unit registers [llength [ends_named_registers $prefixes]]"
    report_ends "unit $unit" $ends
  }
}

puts "=== failing endpoints"
report_checks -slack_max 0 -path_count 200 -format end -digits 1

report_estimate
report_cell_usage
