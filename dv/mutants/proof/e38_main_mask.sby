[options]
mode prove

[engines]
abc pdr

[script]
# The adaptation reads no mask bit of the main tap (bit 2). The port is split
# into single bits so that the check can name that bit alone. The second check
# finds the readers of bit 3, so that a split under other names cannot pass
# unnoticed. Both shipped lane counts are checked, 112 and 16.
read_verilog -Iinclude blt_clock_gate.v beq_adapt.v beq_adapt_integ.v beq_adapt_update.v beq_adapt_room.v beq_adapt_residual.v
chparam -set LANES 112 beq_adapt
hierarchy -top beq_adapt
proc
flatten
opt_clean
splitnets -ports -format _
opt_clean
select -assert-none w:mask_2 %co1 w:mask_2 %d
select -assert-min 1 w:mask_3 %co1 w:mask_3 %d
select -assert-count 784 w:adc_data_*
design -reset

read_verilog -Iinclude blt_clock_gate.v beq_adapt.v beq_adapt_integ.v beq_adapt_update.v beq_adapt_room.v beq_adapt_residual.v
chparam -set LANES 16 beq_adapt
hierarchy -top beq_adapt
proc
flatten
opt_clean
splitnets -ports -format _
opt_clean
select -assert-none w:mask_2 %co1 w:mask_2 %d
select -assert-min 1 w:mask_3 %co1 w:mask_3 %d
select -assert-count 112 w:adc_data_*
design -reset

read_verilog -Iinclude gold_beq_regs_coef.v
rename beq_regs_coef beq_regs_coef_gold
read_verilog -Iinclude beq_regs_coef.v
read_verilog -formal -Iinclude e38_main_mask.sv
prep -flatten -top e38_main_mask
opt -full
opt_merge -share_all
setundef -zero
opt -fast

[files]
gold_beq_regs_coef.v gold/beq_regs_coef.v
rtl/beq_regs_coef.v
rtl/beq_adapt.v
rtl/beq_adapt_integ.v
rtl/beq_adapt_update.v
rtl/beq_adapt_room.v
rtl/beq_adapt_residual.v
rtl/blt_clock_gate.v
rtl/include
dv/mutants/proof/e38_main_mask.sv
