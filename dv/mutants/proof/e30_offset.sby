# Induction over the window: the changed start (every metric -1) is the
# unchanged start (every metric 0) less one in every state. Every step keeps
# a common offset of its metric vector and its decisions (offset task) and
# maps a vector within 255 of its smallest member to another such vector
# (spread task). The final state selection compares the same modular
# differences as a step, so the decisions of every window are the same.
# The squares are cut after both copies' distance registers are merged, so
# both tasks hold for any 8-bit branch metrics.
# Bounded: a step has no feedback and every flop loads from the inputs of
# the last two edges, so depth 3 from a free start covers every input.
[tasks]
offset
spread

[options]
mode bmc
depth 3

[engines]
smtbmc yices

[script]
read_verilog -Iinclude beq_acs.v
read_verilog -formal -Iinclude e30_offset.sv
offset: chparam -set CHECK 0 e30_offset
spread: chparam -set CHECK 1 e30_offset
prep -flatten -top e30_offset
opt -full
opt_merge -share_all
cutpoint w:*square*

[files]
rtl/beq_acs.v
rtl/include
dv/mutants/proof/e30_offset.sv
