// Loops are left rolled, as in the crossbar bench, to keep the C++ of the
// sixteen subswitches small
--unroll-count 1
-CFLAGS -O1
-f rtl/hmk_large.f
rtl/assert/hmk_switch_large_chk.sv
rtl/assert/hmk_switch_large_bind.sv
rtl/assert/hmk_subswitch_chk.sv
rtl/assert/hmk_subswitch_bind.sv
rtl/assert/hmk_vcalloc_chk.sv
rtl/assert/hmk_vcalloc_bind.sv
rtl/assert/hmk_outq_chk.sv
rtl/assert/hmk_outq_bind.sv
dv/unit/switch/hmk_switch_tb_pkg.sv
dv/unit/switch/hmk_switch_tb.sv
