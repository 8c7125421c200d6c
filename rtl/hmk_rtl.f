rtl/hmk_pkg.sv
rtl/if/hmk_flit_if.sv
rtl/if/hmk_credit_if.sv
rtl/if/hmk_txq_if.sv
rtl/if/hmk_front_if.sv
rtl/if/hmk_lookup_if.sv
rtl/if/hmk_route_if.sv
rtl/if/hmk_xbar_if.sv
rtl/if/hmk_outcredit_if.sv
rtl/if/hmk_cfg_if.sv
rtl/if/hmk_table_access_if.sv
rtl/if/hmk_port_ctrl_if.sv
rtl/if/hmk_timeout_if.sv
rtl/if/hmk_mirror_if.sv
-f rtl/prim/hmk_prim.f
-f rtl/link/hmk_link.f
-f rtl/inbuf/hmk_inbuf.f
-f rtl/route/hmk_route.f
-f rtl/switch/hmk_switch.f
-f rtl/fault/hmk_fault.f
-f rtl/mgmt/hmk_mgmt.f
rtl/hmk_router.sv
