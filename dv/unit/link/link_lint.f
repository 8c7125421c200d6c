rtl/hmk_pkg.sv
rtl/if/hmk_flit_if.sv
rtl/if/hmk_credit_if.sv
rtl/if/hmk_mirror_if.sv
rtl/if/hmk_txq_if.sv
rtl/if/hmk_port_ctrl_if.sv
-f rtl/prim/hmk_prim.f
-f rtl/link/hmk_link.f
dv/unit/link/hmk_link_lint.sv
rtl/assert/hmk_link_chk.sv
rtl/assert/hmk_link_bind.sv
