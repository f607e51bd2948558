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
gold/blt_clock_gate.v
gold/blt_crc16.v
gold/blt_deframer.v
gold/blt_rx_glue.v
gold/blt_bundle_launch.v
gold/include
dv/mutants/proof/m01_stall.sv
