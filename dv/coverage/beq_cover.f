+incdir+rtl/include
dv/checkers/beq_cover.sv
dv/checkers/beq_cover_bind.sv
