rtl/hmk_pkg.sv
-f rtl/prim/hmk_prim.f
rtl/assert/hmk_prim_chk_fifo.sv
rtl/assert/hmk_prim_chk_arb.sv
rtl/assert/hmk_prim_chk_ram.sv
rtl/assert/hmk_prim_bind.sv
rtl/assert/hmk_prim_chk_tmr.sv
rtl/assert/hmk_prim_chk_ecc.sv
rtl/assert/hmk_prim_bind_regs.sv
dv/unit/prim/tb_regs.sv
dv/unit/prim/secded_width_check.sv
dv/unit/prim/secded_prefix_check.sv
dv/unit/prim/tb_secded.sv
dv/unit/prim/tb_crc.sv
dv/unit/prim/fifo_check.sv
dv/unit/prim/tb_fifo.sv
dv/unit/prim/rr_check.sv
dv/unit/prim/age_check.sv
dv/unit/prim/tb_arb.sv
dv/unit/prim/ram_1r1w_check.sv
dv/unit/prim/ram_1rw_check.sv
dv/unit/prim/tb_ram.sv
dv/unit/prim/tb_rst_sync.sv
