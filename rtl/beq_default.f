-f rtl/beq_rtl.f
