[tasks]
bg
no_bg

[options]
mode prove

[engines]
abc pdr

# The receive glue as built and with the row's change, from reset, must agree
# on every output for any input sequence. The reset state is taken by
# simulating the reset, because both copies must start from the same state.
[script]
read_verilog -Iinclude gold_glue.v
rename blt_rx_glue gold
read_verilog -Iinclude gate_glue.v
rename blt_rx_glue gate
no_bg: chparam -set BG_MONITOR 0 gold gate
prep
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sim -clock in_clk -resetn in_rst_n -rstlen 4 -n 2 -w miter

[files]
gold_glue.v gold/blt_rx_glue.v
gate_glue.v rtl/blt_rx_glue.v
include gold/include
