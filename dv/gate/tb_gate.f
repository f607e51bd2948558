+incdir+rtl/include
+incdir+dv/tests
+incdir+dv/tb
dv/tb/blt_partner.sv
dv/tb/blt_afe_ideal.sv
dv/tb/blt_afe_model.sv
dv/tb/blt_apb_bfm.sv
dv/tb/blt_tx_monitor.sv
dv/gate/blt_top_gate.sv
dv/tb/tb_top.sv
