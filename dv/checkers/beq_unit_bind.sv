bind beq_dfe beq_dfe_checker #(.LANES(LANES)) u_dfe_checker (.*);

bind beq_out beq_out_checker #(
    .LANES(LANES),
    .MLSD (MLSD)
) u_out_checker (.*);

bind beq_ffe beq_ffe_checker u_ffe_checker (.*);

bind beq_adapt beq_adapt_checker #(
    .NTAPS(NTAPS),
    .NCOEF(NCOEF)
) u_adapt_checker (.*);

bind beq_mlsd beq_mlsd_checker #(.LANES(LANES)) u_mlsd_checker (.*);
