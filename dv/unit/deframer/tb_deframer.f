+incdir+rtl/include
rtl/blt_crc16.v
rtl/blt_deframer.v
dv/checkers/blt_deframer_checker.sv
dv/unit/deframer/tb_deframer.sv
