# CLOCKS
# Times are in ps, the unit of the ASAP7 libraries.
set clock_period 2108.0

create_clock -name rx_clk -period $clock_period [get_ports rx_clk]
create_clock -name tx_clk -period $clock_period [get_ports tx_clk]

# CLOCK CROSSINGS
# The clocks are independent (up to 200 ppm apart), so a hold check between
# them has no meaning. The crossings are the toggle-qualified bundle, the bit
# synchronizers and the receive-reset level, and the bundle spacing argument
# needs each of them to arrive within one receive period. A maximum delay
# without clock latency stands in for the cut a clock group would make.
set_false_path -hold -from [get_clocks rx_clk] -to [get_clocks tx_clk]
set_false_path -hold -from [get_clocks tx_clk] -to [get_clocks rx_clk]
set_max_delay -ignore_clock_latency $clock_period -from [get_clocks rx_clk] -to [get_clocks tx_clk]
set_max_delay -ignore_clock_latency $clock_period -from [get_clocks tx_clk] -to [get_clocks rx_clk]

# PORT BUDGET (doc/interface.rst, "Port timing")
# A delay of 0 took the flops outside the block as clocked by the ideal edge,
# while the registers behind the ports see the clock 60 to 180 ps later
# through this block's tree, so hold repair buffered almost every input.
# The flops on the far side of every port are clocked from the same source
# through a clock tree of the same kind as this block's, and a tree of the
# same kind is slower at the slow corner (WC) than at the fast one (BC).
# Per corner: the clock latency of those flops (rising edge at the flop,
# after the edge at our clock pin), the least clock-to-Q of a launching flop
# (the library's fastest flop, least load), the most hold of a capturing flop
# (at the slews of such a tree), no wire delay at least, and logic and wire
# (with clock-to-Q or setup) at most 30% of the period after its clock edge.
set port_share  [expr {0.3 * $clock_period}]
set port_wire_min 0.0

set clock_q_min_fast  30.0
set clock_q_min_slow  65.0
set hold_max_fast     15.0
set hold_max_slow     30.0

set rx_latency_min_fast  80.0
set rx_latency_max_fast 105.0
set rx_latency_min_slow 140.0
set rx_latency_max_slow 185.0
set tx_latency_min_fast  55.0
set tx_latency_max_fast  95.0
set tx_latency_min_slow 110.0
set tx_latency_max_slow 175.0

# An input changes no earlier than the launching flop's latency, clock-to-Q
# and wire, and settles by its latest latency plus the share. An output must
# hold past the capturing flop's latest latency plus hold, less the wire, and
# arrive by the share before the capturing flop's earliest latency.
foreach domain {rx tx} {
  foreach speed {fast slow} {
    set ${domain}_in_min_${speed} [expr {[set ${domain}_latency_min_${speed}] + [set clock_q_min_${speed}] + $port_wire_min}]
    set ${domain}_out_min_${speed} [expr {$port_wire_min - [set hold_max_${speed}] - [set ${domain}_latency_max_${speed}]}]
  }
  set ${domain}_in_max [expr {[set ${domain}_latency_max_slow] + $port_share}]
  set ${domain}_out_max [expr {$port_share - [set ${domain}_latency_min_fast]}]
}

# One constraint file serves both corners. The maximum delays above hold at
# both; a minimum delay does not. Taken at both corners, the smaller value
# would time the inputs at the slow corner against a partner as early as at
# the fast one, and the outputs at the fast corner against one as late as at
# the slow one, and hold repair would buffer nearly every port for cases that
# a tree of the same kind does not produce. So the inputs take their slow-corner value and the outputs
# their fast-corner one. Each flatters the other corner, so sign-off
# (pnr/signoff.tcl) times the ports again at each corner with that corner's
# own minimum delays, and make pnr fails on negative hold slack there.
set rx_in_min  $rx_in_min_slow
set tx_in_min  $tx_in_min_slow
set rx_out_min $rx_out_min_fast
set tx_out_min $tx_out_min_fast

# RECEIVE PORTS
set rx_input_ports  {afe_dec[*] afe_err[*] psel penable pwrite paddr[*] pwdata[*]}
set rx_output_ports {afe_dac_code[*] prdata[*] pready pslverr irq rx_mission}
set rx_async_ports  {afe_cdr_lock pcs_link_fault rx_rst_n test_en}
set rx_inputs  [get_ports $rx_input_ports]
set rx_outputs [get_ports $rx_output_ports]
set rx_async   [get_ports $rx_async_ports]

set_input_delay -clock rx_clk -max $rx_in_max $rx_inputs
set_input_delay -clock rx_clk -min $rx_in_min $rx_inputs
set_output_delay -clock rx_clk -max $rx_out_max $rx_outputs
set_output_delay -clock rx_clk -min $rx_out_min $rx_outputs
set_input_delay -clock rx_clk -max $rx_in_max $rx_async
set_input_delay -clock rx_clk -min $rx_in_min $rx_async

# TRANSMIT PORTS
set tx_input_ports  {pcs_tx_sym[*]}
set tx_output_ports {ser_tx_sym[*] drv_cm2[*] drv_cm1[*] drv_c0[*] drv_cp1[*] drv_load tx_mission}
set tx_async_ports  {tx_rst_n}
set tx_inputs  [get_ports $tx_input_ports]
set tx_outputs [get_ports $tx_output_ports]
set tx_async   [get_ports $tx_async_ports]

set_input_delay -clock tx_clk -max $tx_in_max $tx_inputs
set_input_delay -clock tx_clk -min $tx_in_min $tx_inputs
set_output_delay -clock tx_clk -max $tx_out_max $tx_outputs
set_output_delay -clock tx_clk -min $tx_out_min $tx_outputs
set_input_delay -clock tx_clk -max $tx_in_max $tx_async
set_input_delay -clock tx_clk -min $tx_in_min $tx_async

# ASYNCHRONOUS AND STATIC INPUTS
# CDR lock has no clock relation and enters through a two-flop synchronizer.
set_false_path -from [get_ports afe_cdr_lock]

# The PCS link fault is a held level and enters through a two-flop synchronizer.
set_false_path -from [get_ports pcs_link_fault]

# Resets assert asynchronously and are released by their reset synchronizers.
# The receive reset also enters the transmit domain as a level, which keeps
# the crossing delay above.
set_false_path -from [get_ports {rx_rst_n tx_rst_n}] -to [all_registers -async_pins]

# The test enable is static in mission mode and only holds the clock gates open.
set_false_path -from [get_ports test_en]
