-f rtl/hmk_rtl.f
