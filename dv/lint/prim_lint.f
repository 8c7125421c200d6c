-f dv/lint/prim_elab.f
rtl/assert/hmk_prim_chk_fifo.sv
rtl/assert/hmk_prim_chk_arb.sv
rtl/assert/hmk_prim_chk_ram.sv
rtl/assert/hmk_prim_bind.sv
