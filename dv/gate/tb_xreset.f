+incdir+rtl/include
dv/gate/tb_xreset.sv
