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
-f rtl/switch/hmk_switch.f
dv/unit/switch/hmk_switch_lint.sv
dv/unit/switch/hmk_switch_lint_large.sv
