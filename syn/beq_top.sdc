# CLOCK
# Times are in ps, the unit of the ASAP7 libraries.
set clock_period 2108.0

create_clock -name rx_clk -period $clock_period [get_ports rx_clk]

# PORT BUDGET (doc/eq_interface.rst, "Port timing")
# The flops on the far side of every port are clocked from the same source
# through a clock tree of the same kind as this block's, which is slower at
# the slow corner (WC) than at the fast one (BC). Per corner: the clock
# latency of those flops, the least clock-to-Q of a launching flop, the most
# hold of a capturing flop, no wire delay at least, and logic and wire at most
# 30% of the period after their clock edge.
set port_share    [expr {0.3 * $clock_period}]
set port_wire_min 0.0

set clock_q_min_fast 30.0
set clock_q_min_slow 65.0
set hold_max_fast    15.0
set hold_max_slow    30.0

set rx_latency_min_fast 150.0
set rx_latency_max_fast 200.0
set rx_latency_min_slow 265.0
set rx_latency_max_slow 325.0

foreach speed {fast slow} {
  set rx_in_min_${speed} [expr {[set rx_latency_min_${speed}] + [set clock_q_min_${speed}] + $port_wire_min}]
  set rx_out_min_${speed} [expr {$port_wire_min - [set hold_max_${speed}] - [set rx_latency_max_${speed}]}]
}
set rx_in_max  [expr {$rx_latency_max_slow + $port_share}]
set rx_out_max [expr {$port_share - $rx_latency_min_fast}]

# One file serves both corners, and a minimum delay has a value for each. The
# inputs take their slow-corner value and the outputs their fast-corner one,
# the pair that a tree of the same kind produces, and sign-off times the
# ports again at each corner with that corner's own values.
set rx_in_min  $rx_in_min_slow
set rx_out_min $rx_out_min_fast

# PORTS
set rx_input_ports  {adc_data[*] adc_valid dac_code[*] adapt_freeze psel penable pwrite paddr[*] pwdata[*]}
set rx_output_ports {dfe_dec[*] dfe_err[*] dfe_esign[*] dfe_valid pcs_dec[*] pcs_valid prdata[*] pready pslverr
                     irq}
set rx_async_ports  {rx_rst_n test_en}

foreach group {input async} {
  set ports [get_ports [set rx_${group}_ports]]
  set_input_delay -clock rx_clk -max $rx_in_max $ports
  set_input_delay -clock rx_clk -min $rx_in_min $ports
}
set rx_outputs [get_ports $rx_output_ports]
set_output_delay -clock rx_clk -max $rx_out_max $rx_outputs
set_output_delay -clock rx_clk -min $rx_out_min $rx_outputs

# ASYNCHRONOUS AND STATIC INPUTS
# The reset asserts asynchronously and is released by the reset synchronizer.
# The test enable is static in mission mode and only holds the clock gates open.
set_false_path -from [get_ports rx_rst_n] -to [all_registers -async_pins]
set_false_path -from [get_ports test_en]
