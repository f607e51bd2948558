-f rtl/blt_rtl.f
-GBG_MONITOR=0
