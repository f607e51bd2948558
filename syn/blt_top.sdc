# CLOCKS
# Times are in ps, the unit of the ASAP7 libraries.
set clock_period 2108.0
set io_max [expr {0.3 * $clock_period}]
set io_min 0.0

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

# RECEIVE PORTS
set rx_inputs [get_ports {afe_dec[*] afe_err[*] psel penable pwrite paddr[*] pwdata[*]}]
set rx_outputs [get_ports {afe_dac_code[*] prdata[*] pready pslverr irq rx_mission}]
set rx_async [get_ports {afe_cdr_lock pcs_link_fault rx_rst_n test_en}]

set_input_delay -clock rx_clk -max $io_max $rx_inputs
set_input_delay -clock rx_clk -min $io_min $rx_inputs
set_output_delay -clock rx_clk -max $io_max $rx_outputs
set_output_delay -clock rx_clk -min $io_min $rx_outputs
set_input_delay -clock rx_clk -max $io_max $rx_async
set_input_delay -clock rx_clk -min $io_min $rx_async

# TRANSMIT PORTS
set tx_inputs [get_ports {pcs_tx_sym[*]}]
set tx_outputs [get_ports {ser_tx_sym[*] drv_cm2[*] drv_cm1[*] drv_c0[*] drv_cp1[*] drv_load tx_mission}]
set tx_async [get_ports {tx_rst_n}]

set_input_delay -clock tx_clk -max $io_max $tx_inputs
set_input_delay -clock tx_clk -min $io_min $tx_inputs
set_output_delay -clock tx_clk -max $io_max $tx_outputs
set_output_delay -clock tx_clk -min $io_min $tx_outputs
set_input_delay -clock tx_clk -max $io_max $tx_async
set_input_delay -clock tx_clk -min $io_min $tx_async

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
