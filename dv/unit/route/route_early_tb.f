rtl/hmk_pkg.sv
rtl/if/hmk_cfg_if.sv
rtl/if/hmk_flit_if.sv
rtl/if/hmk_front_if.sv
rtl/if/hmk_lookup_if.sv
rtl/if/hmk_route_if.sv
rtl/if/hmk_timeout_if.sv
rtl/if/hmk_table_access_if.sv
-f rtl/prim/hmk_prim.f
-f rtl/route/hmk_route.f
rtl/assert/hmk_prim_chk_fifo.sv
rtl/assert/hmk_prim_chk_arb.sv
rtl/assert/hmk_prim_chk_ram.sv
rtl/assert/hmk_prim_bind.sv
rtl/assert/hmk_table_chk.sv
rtl/assert/hmk_table_bind.sv
rtl/assert/hmk_route_chk.sv
rtl/assert/hmk_route_bind.sv
dv/unit/route/route_access_driver.sv
dv/unit/route/route_early_tb.sv
