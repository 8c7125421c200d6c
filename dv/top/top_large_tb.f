// The flattened 32-port bench is about 300 MB of C++ and takes over an hour
// at -Os on a loaded host, so it is compiled without C++ optimization
-CFLAGS -O0
--output-groups 32
-f rtl/hmk_large.f
+incdir+dv/top
-f rtl/hmk_assert.f
dv/top/hmk_top_regs_pkg.sv
dv/top/hmk_top_tb_pkg.sv
dv/top/hmk_top_apb_if.sv
dv/top/hmk_top_serializer.sv
dv/top/hmk_top_endpoint.sv
dv/top/hmk_top_tb.sv
