bind beq_dfe beq_dfe_checker #(.LANES(LANES)) u_dfe_checker (.*);

bind beq_out beq_out_checker #(
    .LANES(LANES),
    .MLSD (MLSD)
) u_out_checker (.*);
