rtl/assert/hmk_prim_chk_arb.sv
rtl/assert/hmk_prim_chk_fifo.sv
rtl/assert/hmk_prim_chk_ram.sv
rtl/assert/hmk_prim_bind.sv
rtl/assert/hmk_link_chk.sv
rtl/assert/hmk_link_bind.sv
rtl/assert/hmk_inbuf_chk.sv
rtl/assert/hmk_inbuf_bind.sv
rtl/assert/hmk_table_chk.sv
rtl/assert/hmk_table_bind.sv
rtl/assert/hmk_route_chk.sv
rtl/assert/hmk_route_bind.sv
rtl/assert/hmk_switch_chk.sv
rtl/assert/hmk_switch_bind.sv
rtl/assert/hmk_vcalloc_chk.sv
rtl/assert/hmk_vcalloc_bind.sv
rtl/assert/hmk_switch_large_chk.sv
rtl/assert/hmk_switch_large_bind.sv
rtl/assert/hmk_subswitch_chk.sv
rtl/assert/hmk_subswitch_bind.sv
rtl/assert/hmk_outq_chk.sv
rtl/assert/hmk_outq_bind.sv
rtl/assert/hmk_fault_chk.sv
rtl/assert/hmk_fault_bind.sv
rtl/assert/hmk_mgmt_chk.sv
rtl/assert/hmk_mgmt_bind.sv
rtl/assert/hmk_link_cover.sv
rtl/assert/hmk_inbuf_cover.sv
rtl/assert/hmk_route_cover.sv
rtl/assert/hmk_outq_cover.sv
rtl/assert/hmk_fault_cover.sv
rtl/assert/hmk_cover_bind.sv
