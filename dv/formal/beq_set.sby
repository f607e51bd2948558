# FFE at 16 lanes and FFE_POST = 2: every output of a word comes from the
# coefficient set of its own edge. Two copies take the same samples and the
# same set only at the edge of the marked word.
# Bounded: every flop of the FFE loads at every edge, so the state after 6
# edges follows from the inputs alone, and the word of edge 7 with free
# inputs and resets before it covers every word. Its outputs are seen at
# step 13, so depth 14 is complete.
[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -I include beq_adder_tree.v beq_ffe.v beq_set_formal.sv --top beq_set_formal
prep -top beq_set_formal
setundef -anyseq

[files]
rtl/beq_adder_tree.v
rtl/beq_ffe.v
include rtl/include
dv/formal/beq_set_formal.sv
