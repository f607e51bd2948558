bind blt_top blt_top_checker u_top_checker (.*);

bind blt_top blt_climb_take_checker u_blt_climb_take_checker (
    .clk        (rx_clk),
    .rst_n      (rx_rst_sync_n),
    .climb_abort(blt_hcl_abort),
    .cmd_valid  (blt_hcl_cmd_valid),
    .cmd_type   (blt_hcl_cmd_type),
    .cmd_ready  (blt_hcl_cmd_ready)
);
