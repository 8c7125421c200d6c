rtl/hmk_pkg.sv
rtl/if/hmk_cfg_if.sv
rtl/if/hmk_credit_if.sv
rtl/if/hmk_front_if.sv
rtl/if/hmk_mirror_if.sv
rtl/if/hmk_outcredit_if.sv
rtl/if/hmk_route_if.sv
rtl/if/hmk_txq_if.sv
rtl/if/hmk_xbar_if.sv
rtl/prim/hmk_secded_enc.sv
rtl/prim/hmk_secded_dec.sv
rtl/prim/hmk_tmr_reg.sv
rtl/prim/hmk_rr_arb.sv
rtl/prim/hmk_age_arb.sv
rtl/prim/hmk_fifo.sv
rtl/switch/hmk_outq_fifo.sv
rtl/switch/hmk_vcalloc.sv
rtl/switch/hmk_swalloc.sv
rtl/switch/hmk_xbar.sv
rtl/switch/hmk_switch.sv
rtl/switch/hmk_outq.sv
rtl/assert/hmk_switch_chk.sv
rtl/assert/hmk_switch_bind.sv
rtl/assert/hmk_vcalloc_chk.sv
rtl/assert/hmk_vcalloc_bind.sv
rtl/assert/hmk_outq_chk.sv
rtl/assert/hmk_outq_bind.sv
rtl/switch/hmk_buffer_claim.sv
dv/unit/switch/hmk_switch_tb_pkg.sv
dv/unit/switch/hmk_buffer_claim_tb.sv
dv/unit/switch/hmk_vcalloc_tb.sv
dv/unit/switch/hmk_vcalloc_large_tb.sv
dv/unit/switch/hmk_switch_tb.sv
dv/unit/switch/hmk_outq_tb.sv
