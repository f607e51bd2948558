[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -Iinclude blt_clock_gate.v blt_crc16.v blt_deframer.v blt_rx_glue.v blt_bundle_launch.v
read_verilog -formal m01_stall.sv
prep -top m01_stall

[files]
rtl/blt_clock_gate.v
rtl/blt_crc16.v
rtl/blt_deframer.v
rtl/blt_rx_glue.v
rtl/blt_bundle_launch.v
rtl/include
dv/mutants/proof/m01_stall.sv
