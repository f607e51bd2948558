# Coefficient registers and adaptation at 16 lanes and FFE_POST = 2, with
# free APB transfers, samples, decisions, masks and resets, and the clock
# gate of the adaptation as in the design (two steps a clock cycle).
# Unbounded: k-induction at depth 8 (4 clock cycles), helped by internal
# invariants of the register and adaptation units.
[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal beq_formal_clock.v
read_slang --extern-modules -f rtl/beq_rtl.f beq_coef_formal.sv --top beq_coef_formal
prep -top beq_coef_formal
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
rtl rtl
dv/formal/beq_formal_clock.v
dv/formal/beq_coef_formal.sv
