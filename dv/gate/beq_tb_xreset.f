dv/gate/beq_tb_xreset.sv
