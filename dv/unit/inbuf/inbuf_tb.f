rtl/hmk_pkg.sv
rtl/if/hmk_flit_if.sv
rtl/if/hmk_credit_if.sv
rtl/if/hmk_front_if.sv
rtl/if/hmk_port_ctrl_if.sv
rtl/if/hmk_timeout_if.sv
-f rtl/prim/hmk_prim.f
-f rtl/inbuf/hmk_inbuf.f
rtl/assert/hmk_prim_chk_fifo.sv
rtl/assert/hmk_prim_chk_arb.sv
rtl/assert/hmk_prim_chk_ram.sv
rtl/assert/hmk_prim_bind.sv
rtl/assert/hmk_inbuf_chk.sv
rtl/assert/hmk_inbuf_bind.sv
+incdir+dv/unit/inbuf
dv/unit/inbuf/tb_inbuf_bench.sv
dv/unit/inbuf/tb_inbuf.sv
dv/unit/inbuf/tb_inbuf_mgmt.sv
