+incdir+rtl/include
+incdir+dv/tests
+incdir+dv/tb
dv/tb/beq_apb_bfm.sv
dv/tb/beq_case_reader.sv
dv/gate/beq_top_gate.sv
dv/tb/beq_tb.sv
