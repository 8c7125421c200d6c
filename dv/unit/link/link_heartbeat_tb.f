rtl/hmk_pkg.sv
-f rtl/prim/hmk_prim.f
rtl/link/hmk_link_tx.sv
dv/unit/link/tb_link_heartbeat.sv
