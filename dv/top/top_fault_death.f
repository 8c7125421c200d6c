+define+HMK_TOP_FAULT_TESTS
+define+HMK_FAULT_DEATH
-f dv/top/top_tb.f
