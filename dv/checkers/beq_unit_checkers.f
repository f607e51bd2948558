dv/checkers/beq_dfe_checker.sv
dv/checkers/beq_out_checker.sv
dv/checkers/beq_ffe_checker.sv
dv/checkers/beq_mlsd_checker.sv
dv/checkers/beq_adapt_checker.sv
dv/checkers/beq_unit_bind.sv
