# Expected: FAIL. A commit tightens the limits of c(-2) while its integrator
# has moved since the last boundary (U = 2), c(-2) is then masked, and the
# next boundary loads the integrator, outside the limits in force. The
# scenario is fixed by assumptions and the check fails at step 47.
[options]
mode bmc
depth 52
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal beq_formal_clock.v
read_slang -I include --extern-modules -G WITNESS=1 blt_clock_gate.v beq_regs_coef.v beq_regs.v beq_adapt.v beq_coef_formal.sv --top beq_coef_formal
prep -top beq_coef_formal
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
rtl/blt_clock_gate.v
rtl/beq_regs_coef.v
rtl/beq_regs.v
rtl/beq_adapt.v
include rtl/include
dv/formal/beq_formal_clock.v
dv/formal/beq_coef_formal.sv
