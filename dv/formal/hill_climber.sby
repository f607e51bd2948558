# Hill climber with free handshake and window results, both builds.
[tasks]
cm2
no_cm2

[options]
mode prove
# The base case reaches the first command of a run, offered in cycle 3 after reset.
depth 5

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
