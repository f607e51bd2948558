# CLOCK
# One Bataan-EQ unit on its own, with its clock on port clk. Times are in ps.
set clock_period 2108.0
set io_in_max [expr {0.1 * $clock_period}]
set io_out_max [expr {0.3 * $clock_period}]
set io_min 0.0

create_clock -name clk -period $clock_period [get_ports clk]

# PORTS
# Every Bataan-EQ unit drives its outputs from registers, so an input gets
# the budget of a register's clock-to-output and the wire from it. Outputs
# keep the top-level budget.
set_input_delay -clock clk -max $io_in_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_out_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# ASYNCHRONOUS AND STATIC INPUTS
# Resets are asserted asynchronously and released by the reset synchronizer
# of the top level, and the test enable is static in mission mode.
foreach name {rst_n test_en} {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    set_false_path -from $port
  }
}

# RESET PINS
# Resets are unbuffered until placement, so only data pins are timed. A unit
# without reset pins would leave the command naming nothing.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}
