# Output select with word numbers on both paths, free mode requests and resets.
[options]
mode prove
depth 40

[engines]
smtbmc yices

[script]
read_slang -I include beq_out.v beq_out_formal.sv --top beq_out_formal
prep -top beq_out_formal
setundef -anyseq

[files]
rtl/beq_out.v
include rtl/include
dv/formal/beq_out_formal.sv
