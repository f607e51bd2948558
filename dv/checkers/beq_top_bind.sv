bind beq_top beq_top_checker #(
    .LANES   (LANES),
    .MLSD    (MLSD),
    .FFE_POST(FFE_POST)
) u_top_checker (.*);
