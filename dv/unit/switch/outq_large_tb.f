+define+HMK_LARGE
rtl/hmk_pkg.sv
rtl/if/hmk_cfg_if.sv
rtl/if/hmk_credit_if.sv
rtl/if/hmk_mirror_if.sv
rtl/if/hmk_outcredit_if.sv
rtl/if/hmk_txq_if.sv
rtl/if/hmk_xbar_if.sv
rtl/prim/hmk_secded_enc.sv
rtl/prim/hmk_secded_dec.sv
rtl/prim/hmk_tmr_reg.sv
rtl/prim/hmk_fifo.sv
rtl/switch/hmk_outq_fifo.sv
rtl/switch/hmk_outq.sv
rtl/assert/hmk_outq_chk.sv
rtl/assert/hmk_outq_bind.sv
dv/unit/switch/hmk_switch_tb_pkg.sv
dv/unit/switch/hmk_outq_tb.sv
