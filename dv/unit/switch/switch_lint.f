-f dv/unit/switch/switch_elab.f
rtl/assert/hmk_switch_chk.sv
rtl/assert/hmk_switch_bind.sv
rtl/assert/hmk_vcalloc_chk.sv
rtl/assert/hmk_vcalloc_bind.sv
rtl/assert/hmk_outq_chk.sv
rtl/assert/hmk_outq_bind.sv
