// Compiled without C++ optimization to keep the build of sixteen
// subswitch copies within the runner limit
-CFLAGS -O0
--output-groups 16
-f rtl/hmk_large.f
dv/unit/xbar_hier/tb_xbar_hier.sv
