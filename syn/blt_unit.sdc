# CLOCK
# One unit on its own, with its clock on port clk. Times are in ps.
set clock_period 2108.0
set io_max [expr {0.3 * $clock_period}]
set io_min 0.0

create_clock -name clk -period $clock_period [get_ports clk]

# PORTS
# Every unit port gets the same budget as a top-level port, which is
# pessimistic for a port that another unit drives straight from a register.
set_input_delay -clock clk -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# ASYNCHRONOUS AND STATIC INPUTS
# Resets are asserted asynchronously and released by the reset synchronizers
# of the top level, and the test enable is static in mission mode.
foreach name {rst_n rx_rst_n test_en} {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    set_false_path -from $port
  }
}

# RESET PINS
# Resets are unbuffered until placement, so only data pins are timed.
set_false_path -to [all_registers -async_pins]
