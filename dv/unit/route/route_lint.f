rtl/hmk_pkg.sv
rtl/if/hmk_cfg_if.sv
rtl/if/hmk_flit_if.sv
rtl/if/hmk_front_if.sv
rtl/if/hmk_lookup_if.sv
rtl/if/hmk_route_if.sv
rtl/if/hmk_timeout_if.sv
rtl/if/hmk_table_access_if.sv
rtl/prim/hmk_secded_enc.sv
rtl/prim/hmk_secded_dec.sv
rtl/prim/hmk_rr_arb.sv
rtl/prim/hmk_tmr_reg.sv
rtl/prim/hmk_ram_1rw.sv
-f rtl/route/hmk_route.f
dv/unit/route/route_access_driver.sv
dv/unit/route/hmk_route_lint.sv
