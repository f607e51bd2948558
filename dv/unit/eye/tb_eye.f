+incdir+rtl/include
rtl/blt_clock_gate.v
rtl/blt_adder_tree.v
rtl/blt_eye_capture.v
rtl/blt_eye_search.v
rtl/blt_eye_monitor.v
dv/checkers/blt_eye_checker.sv
dv/unit/eye/tb_eye.sv
