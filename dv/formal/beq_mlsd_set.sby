# MLSD at 16 lanes, one window of 32 steps: the decisions of a word come from
# the L and P of that word alone. Two copies take the same samples and the
# same L and P only with the marked word, and the gate is held open.
# Bounded: the sample skew, the target line, the distance, metric and path
# registers and the decision registers all load at every edge from the stage
# before, and the metrics and paths of step 0 are constants, so nothing
# passes from one word to the next except through the samples. The decisions
# of word 2 leave at step 38 and depend on the inputs of steps 1 to 3 alone
# (the two copies start from different free states), so they stand for every
# word. Earlier steps hold no check and are skipped.
[options]
mode bmc
depth 39
skip 38

[engines]
smtbmc yices

[script]
read_slang -I include beq_acs.v beq_mlsd_branch.v beq_mlsd.v beq_mlsd_set_formal.sv --top beq_mlsd_set_formal
prep -top beq_mlsd_set_formal
setundef -anyseq

[files]
rtl/beq_acs.v
rtl/beq_mlsd_branch.v
rtl/beq_mlsd.v
include rtl/include
dv/formal/beq_mlsd_set_formal.sv
