# Responder with free frame-good pulses and requests, resets at any cycle.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I include blt_responder.v blt_responder_formal.sv --top blt_responder_formal
prep -top blt_responder_formal
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
rtl/blt_responder.v
include rtl/include
dv/formal/blt_responder_formal.sv
