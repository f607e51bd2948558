-f rtl/beq_rtl.f
-GLANES=16
