+incdir+rtl/include
rtl/blt_clock_gate.v
rtl/blt_reset_sync.v
rtl/beq_acs.v
rtl/beq_adapt.v
rtl/beq_adapt_integ.v
rtl/beq_adapt_update.v
rtl/beq_adapt_room.v
rtl/beq_adapt_residual.v
rtl/beq_adder_tree.v
rtl/beq_dfe.v
rtl/beq_dfe_prefix.v
rtl/beq_ffe.v
rtl/beq_mlsd.v
rtl/beq_mlsd_branch.v
rtl/beq_monitor.v
rtl/beq_out.v
rtl/beq_regs.v
rtl/beq_regs_coef.v
rtl/beq_top.v
