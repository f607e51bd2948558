-f rtl/blt_rtl.f
-GCM2_SEARCH=0
