+incdir+rtl/include
dv/tb/blt_partner.sv
dv/tb/tb_partner_loop.sv
