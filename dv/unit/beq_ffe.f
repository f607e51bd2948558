+incdir+rtl/include
rtl/beq_adder_tree.v
rtl/beq_ffe.v
dv/unit/beq_ffe_tb.sv
