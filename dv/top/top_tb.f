-CFLAGS -O0
+incdir+dv/top
-f rtl/hmk_small.f
-f rtl/hmk_assert.f
dv/top/hmk_top_regs_pkg.sv
dv/top/hmk_top_tb_pkg.sv
dv/top/hmk_top_apb_if.sv
dv/top/hmk_top_serializer.sv
dv/top/hmk_top_endpoint.sv
dv/common/hmk_credit_monitor.sv
dv/top/hmk_top_tb.sv
