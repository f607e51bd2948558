+incdir+rtl/include
rtl/blt_clock_gate.v
rtl/beq_adapt.v
rtl/beq_adapt_integ.v
rtl/beq_adapt_update.v
rtl/beq_adapt_room.v
rtl/beq_adapt_residual.v
dv/unit/beq_adapt_tb.sv
