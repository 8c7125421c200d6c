// All C++ is compiled at -O0, which overrides the -O1 that run_tests.py gives
// fast code. The two compile units of the -O1 build took most of its 2,620 s
// on two cores, and the -O0 build took 626 s, while the tests run about three
// times slower.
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
