+incdir+rtl/include
rtl/blt_clock_gate.v
rtl/beq_acs.v
rtl/beq_mlsd_branch.v
rtl/beq_mlsd.v
dv/unit/beq_mlsd_tb.sv
