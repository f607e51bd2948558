-f rtl/blt_rtl.f
