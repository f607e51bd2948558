# Request engine with every input free and resets at any cycle.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include blt_req_engine.v blt_req_engine_formal.sv --top blt_req_engine_formal
prep -top blt_req_engine_formal
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
rtl/blt_req_engine.v
include rtl/include
dv/formal/blt_req_engine_formal.sv
