+incdir+rtl/include
rtl/blt_hill_climber.v
dv/checkers/blt_hill_climber_checker.sv
dv/checkers/blt_climb_cover.sv
dv/unit/climber/tb_climber.sv
