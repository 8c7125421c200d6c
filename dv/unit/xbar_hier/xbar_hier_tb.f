// Loops are left rolled, because unrolling them in sixteen subswitch copies
// makes about 85 MB of C++ that takes longer to compile than CI allows
--unroll-count 1
-CFLAGS -O1
-f rtl/hmk_large.f
dv/unit/xbar_hier/tb_xbar_hier.sv
