+incdir+rtl/include
+incdir+dv/tests
+incdir+dv/tb
dv/tb/blt_partner.sv
dv/tb/blt_afe_ideal.sv
dv/tb/blt_afe_model.sv
dv/tb/blt_apb_bfm.sv
dv/tb/blt_tx_monitor.sv
dv/checkers/blt_top_checker.sv
dv/checkers/blt_top_bind.sv
dv/checkers/blt_cover.sv
dv/checkers/blt_climb_cover.sv
dv/checkers/blt_bundle_checker.sv
dv/checkers/blt_deframer_checker.sv
dv/checkers/blt_eye_checker.sv
dv/checkers/blt_framer_checker.sv
dv/checkers/blt_hill_climber_checker.sv
dv/checkers/blt_regs_checker.sv
dv/checkers/blt_req_engine_checker.sv
dv/checkers/blt_responder_checker.sv
dv/checkers/blt_supervisor_checker.sv
dv/tb/tb_top.sv
