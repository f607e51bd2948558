+incdir+rtl/include
rtl/blt_clock_gate.v
rtl/beq_adapt.v
dv/unit/beq_adapt_tb.sv
