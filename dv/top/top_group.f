+define+HMK_TOP_FAULT_TESTS
+define+HMK_GROUP_TESTS
-f dv/top/top_tb.f
