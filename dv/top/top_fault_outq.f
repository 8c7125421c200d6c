+define+HMK_TOP_FAULT_TESTS
+define+HMK_FAULT_OUTQ
-f dv/top/top_tb.f
