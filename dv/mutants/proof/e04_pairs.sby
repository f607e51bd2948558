[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -Iinclude gold_beq_acs.v
rename beq_acs beq_acs_gold
read_verilog -Iinclude beq_acs.v
read_verilog -formal e04_pairs.sv
prep -flatten -top e04_pairs
opt -full
opt_merge -share_all

[files]
gold_beq_acs.v gold/beq_acs.v
rtl/beq_acs.v
rtl/include
dv/mutants/proof/e04_pairs.sv
