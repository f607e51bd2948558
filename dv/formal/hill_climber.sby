# Hill climber with free handshake and window results, both builds.
[tasks]
cm2
no_cm2

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
cm2: read_slang -I include blt_hill_climber.v blt_hill_climber_formal.sv --top blt_hill_climber_formal
no_cm2: read_slang -I include blt_hill_climber.v blt_hill_climber_formal.sv --top blt_hill_climber_formal -G CM2_SEARCH=0
prep -top blt_hill_climber_formal
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
rtl/blt_hill_climber.v
include rtl/include
dv/formal/blt_hill_climber_formal.sv
