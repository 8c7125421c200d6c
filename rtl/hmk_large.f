+define+HMK_LARGE
-f rtl/hmk_rtl.f
