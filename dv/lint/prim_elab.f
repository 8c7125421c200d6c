rtl/hmk_pkg.sv
-f rtl/prim/hmk_prim.f
dv/lint/hmk_prim_lint.sv
