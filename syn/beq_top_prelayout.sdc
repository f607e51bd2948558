# CLOCK
# Times are in ps, the unit of the ASAP7 libraries.
set clock_period 2108.0

create_clock -name rx_clk -period $clock_period [get_ports rx_clk]

# PORT BUDGET
# The port delays of the interface specification (Port timing), as the
# layout constraints give them. The flops on the far side of every port are
# clocked from the same source through a clock tree of the same kind as this
# block's. An input changes no earlier than the launching flop's latency and
# least clock-to-Q, and settles by its latest latency plus the port share. An
# output must hold past the capturing flop's latest latency plus hold, and
# arrive by the share before its earliest latency. Inputs take their
# slow-corner minimum and outputs their fast-corner one, as sign-off times
# each corner again with its own. The clock is ideal here, so the block's own
# tree does not delay the capturing edge of an input as it will in layout,
# and the input paths are timed with that much less room.
set port_share    [expr {0.3 * $clock_period}]
set port_wire_min 0.0

set clock_q_min_slow 65.0
set hold_max_fast    15.0

set latency_min_fast 150.0
set latency_max_fast 200.0
set latency_min_slow 265.0
set latency_max_slow 325.0

set in_min  [expr {$latency_min_slow + $clock_q_min_slow + $port_wire_min}]
set in_max  [expr {$latency_max_slow + $port_share}]
set out_min [expr {$port_wire_min - $hold_max_fast - $latency_max_fast}]
set out_max [expr {$port_share - $latency_min_fast}]

# PORTS
set input_ports  {adc_data[*] adc_valid dac_code[*] adapt_freeze psel penable pwrite
                  paddr[*] pwdata[*]}
set output_ports {dfe_dec[*] dfe_err[*] dfe_esign[*] dfe_valid pcs_dec[*] pcs_valid
                  prdata[*] pready pslverr irq}
set async_ports  {rx_rst_n test_en}

set_input_delay -clock rx_clk -max $in_max [get_ports $input_ports]
set_input_delay -clock rx_clk -min $in_min [get_ports $input_ports]
set_output_delay -clock rx_clk -max $out_max [get_ports $output_ports]
set_output_delay -clock rx_clk -min $out_min [get_ports $output_ports]
set_input_delay -clock rx_clk -max $in_max [get_ports $async_ports]
set_input_delay -clock rx_clk -min $in_min [get_ports $async_ports]

# ASYNCHRONOUS AND STATIC INPUTS
# The reset asserts asynchronously and is released by the reset synchronizer.
# The test enable is static in mission mode and only holds the clock gates open.
set_false_path -from [get_ports rx_rst_n] -to [all_registers -async_pins]
set_false_path -from [get_ports test_en]

# RESET PINS
# Resets are unbuffered until placement, so only data pins are timed before it.
set_false_path -to [all_registers -async_pins]
