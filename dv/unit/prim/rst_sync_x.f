rtl/hmk_pkg.sv
rtl/prim/hmk_rst_sync.sv
rtl/prim/hmk_tmr_reg.sv
rtl/prim/hmk_rst_sync_voted.sv
