+incdir+rtl/include
rtl/beq_dfe_prefix.v
rtl/beq_dfe.v
dv/unit/beq_dfe_tb.sv
