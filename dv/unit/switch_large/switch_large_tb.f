+define+HMK_LARGE
rtl/hmk_pkg.sv
rtl/prim/hmk_tmr_reg.sv
rtl/prim/hmk_rr_arb.sv
rtl/switch/hmk_subswitch.sv
rtl/switch/hmk_column.sv
rtl/switch/hmk_credit_assign.sv
rtl/switch/hmk_xbar_hier.sv
dv/unit/switch_large/hmk_xbar_hier_tb.sv
rtl/assert/hmk_subswitch_chk.sv
rtl/assert/hmk_subswitch_bind.sv
