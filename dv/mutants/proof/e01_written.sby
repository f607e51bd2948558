[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -Iinclude gold_beq_regs.v
rename beq_regs beq_regs_gold
read_verilog -Iinclude beq_regs.v
read_verilog -formal e01_written.sv
prep -top e01_written

[files]
gold_beq_regs.v gold/beq_regs.v
rtl/beq_regs.v
rtl/include
dv/mutants/proof/e01_written.sv
