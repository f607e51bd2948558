[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -Iinclude gold_beq_mlsd_branch.v
rename beq_mlsd_branch beq_mlsd_branch_gold
read_verilog -Iinclude beq_mlsd_branch.v
read_verilog -formal e10_sign.sv
prep -flatten -top e10_sign

[files]
gold_beq_mlsd_branch.v gold/beq_mlsd_branch.v
rtl/beq_mlsd_branch.v
rtl/include
dv/mutants/proof/e10_sign.sv
