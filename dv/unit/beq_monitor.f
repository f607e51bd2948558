+incdir+rtl/include
rtl/blt_clock_gate.v
rtl/beq_adder_tree.v
rtl/beq_monitor.v
dv/unit/beq_monitor_tb.sv
