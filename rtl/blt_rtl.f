+incdir+rtl/include
rtl/blt_adder_tree.v
rtl/blt_bundle_capture.v
rtl/blt_bundle_launch.v
rtl/blt_clock_gate.v
rtl/blt_crc16.v
rtl/blt_deframer.v
rtl/blt_eye_capture.v
rtl/blt_eye_monitor.v
rtl/blt_eye_search.v
rtl/blt_framer.v
rtl/blt_hill_climber.v
rtl/blt_prbs31.v
rtl/blt_regs.v
rtl/blt_regs_config.v
rtl/blt_regs_status.v
rtl/blt_req_engine.v
rtl/blt_reset_sync.v
rtl/blt_responder.v
rtl/blt_rx_glue.v
rtl/blt_supervisor.v
rtl/blt_sync_bit.v
rtl/blt_top.v
