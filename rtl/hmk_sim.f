-f rtl/hmk_rtl.f
-f rtl/hmk_assert.f
