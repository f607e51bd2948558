[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -Iinclude gold_beq_dfe_prefix.v gold_beq_dfe.v
rename beq_dfe beq_dfe_gold
rename beq_dfe_prefix beq_dfe_prefix_gold
read_verilog -Iinclude beq_dfe_prefix.v beq_dfe.v
read_verilog -formal -Iinclude e06_lanes.sv
prep -flatten -top e06_lanes
opt -full
opt_merge -share_all
techmap t:$shiftx
setundef -zero
opt -fast

[files]
gold_beq_dfe.v gold/beq_dfe.v
gold_beq_dfe_prefix.v gold/beq_dfe_prefix.v
rtl/beq_dfe.v
rtl/beq_dfe_prefix.v
rtl/include
dv/mutants/proof/e06_lanes.sv
