rtl/prim/hmk_secded_enc.sv
rtl/prim/hmk_secded_dec.sv
rtl/prim/hmk_crc8.sv
rtl/prim/hmk_crc16.sv
rtl/prim/hmk_tmr_reg.sv
rtl/prim/hmk_ecc_reg.sv
rtl/prim/hmk_rr_arb.sv
rtl/prim/hmk_age_arb.sv
rtl/prim/hmk_fifo.sv
rtl/prim/hmk_rst_sync.sv
rtl/prim/hmk_rst_hold.sv
rtl/prim/hmk_rst_sync_voted.sv
rtl/prim/hmk_rst_leaf.sv
rtl/prim/hmk_rst_tree.sv
rtl/prim/hmk_ram_1r1w.sv
rtl/prim/hmk_ram_1rw.sv
