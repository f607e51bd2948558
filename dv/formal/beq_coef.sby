# Coefficient registers and adaptation at 16 lanes and FFE_POST = 2, with
# free APB transfers, samples, decisions and resets, and the clock gate of
# the adaptation as in the design (two steps a clock cycle). ADAPT_MASK is
# never written, because a masked boundary can load an integrator outside
# the limits in force (beq_coef_masked.sby).
# Unbounded: k-induction at depth 8 (4 clock cycles), helped by internal
# invariants of the register and adaptation units (HELPERS).
[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -formal beq_formal_clock.v
read_slang -I include --extern-modules -G MASK_WRITES=0 -G HELPERS=1 blt_clock_gate.v beq_regs_coef.v beq_regs.v beq_adapt.v beq_coef_formal.sv --top beq_coef_formal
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
