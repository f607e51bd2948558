# DFE at 16 lanes against the serial recursion, free samples, L, P and valid.
# The slice tasks prove the slice maps of four lanes each, and the word task
# walks those maps.
# Bounded: a slice task checks maps formed from one registered word, and every
# value of that word is reached one edge after the start, so depth 2 is complete.
[tasks]
slice_0: slice
slice_1: slice
slice_2: slice
slice_3: slice
word

[options]
slice: mode bmc
slice: depth 2
word: mode prove
word: depth 4

[engines]
smtbmc yices

[script]
slice_0: read_slang -D SLICE_GROUP=0 -I include beq_dfe_prefix.v beq_dfe.v beq_dfe_formal.sv --top beq_dfe_formal
slice_1: read_slang -D SLICE_GROUP=1 -I include beq_dfe_prefix.v beq_dfe.v beq_dfe_formal.sv --top beq_dfe_formal
slice_2: read_slang -D SLICE_GROUP=2 -I include beq_dfe_prefix.v beq_dfe.v beq_dfe_formal.sv --top beq_dfe_formal
slice_3: read_slang -D SLICE_GROUP=3 -I include beq_dfe_prefix.v beq_dfe.v beq_dfe_formal.sv --top beq_dfe_formal
word: read_slang -I include beq_dfe_prefix.v beq_dfe.v beq_dfe_formal.sv --top beq_dfe_formal
prep -top beq_dfe_formal
techmap t:$shiftx t:$shift
setundef -anyseq

[files]
rtl/beq_dfe_prefix.v
rtl/beq_dfe.v
include rtl/include
dv/formal/beq_dfe_formal.sv
