// Loops are left rolled. Unrolled once per port, subswitch and endpoint they
// made about 290 MB of C++, against about 235 MB rolled. All C++ is compiled
// at -O0 to keep the build short, because CI runs only three tests on it.
--unroll-count 1
-CFLAGS -O0
--output-groups 32
-f rtl/hmk_large.f
+incdir+dv/top
-f rtl/hmk_assert.f
dv/top/hmk_top_regs_pkg.sv
dv/top/hmk_top_tb_pkg.sv
dv/top/hmk_top_large_upset.sv
dv/top/hmk_top_apb_if.sv
dv/top/hmk_top_serializer.sv
dv/top/hmk_top_endpoint.sv
dv/common/hmk_credit_monitor.sv
dv/top/hmk_top_tb.sv
