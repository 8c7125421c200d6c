+define+SYNTHESIS
-f dv/unit/prim/prim_tb.f
-f rtl/prim/macro/hmk_macro.f
