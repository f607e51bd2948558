bind blt_top blt_top_checker u_top_checker (.*);
