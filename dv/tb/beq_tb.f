+incdir+rtl/include
+incdir+dv/tests
+incdir+dv/tb
dv/checkers/beq_top_checker.sv
dv/checkers/beq_top_bind.sv
dv/tb/beq_apb_bfm.sv
dv/tb/beq_case_reader.sv
dv/tb/beq_tb.sv
-f dv/checkers/beq_unit_checkers.f
