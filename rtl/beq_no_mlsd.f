-f rtl/beq_rtl.f
-GMLSD=0
