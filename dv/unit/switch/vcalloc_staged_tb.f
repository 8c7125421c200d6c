rtl/hmk_pkg.sv
rtl/prim/hmk_tmr_reg.sv
rtl/switch/hmk_vcalloc.sv
rtl/assert/hmk_vcalloc_chk.sv
rtl/assert/hmk_vcalloc_bind.sv
dv/unit/switch/hmk_vcalloc_staged_tb.sv
