# Whole deframer with free decisions: lock, loss and frame-end spacing.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include blt_crc16.v blt_deframer.v blt_deframer_formal.sv --top blt_deframer_formal
prep -top blt_deframer_formal
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
rtl/blt_crc16.v
rtl/blt_deframer.v
include rtl/include
dv/formal/blt_deframer_formal.sv
