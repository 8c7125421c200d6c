# =============================================================================
# hmk_inbuf_alloc.sby
# Slot ownership and free count proof
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -G SLOTS=4 --top hmk_inbuf_alloc_prop hmk_pkg.sv hmk_secded_enc.sv hmk_secded_dec.sv hmk_tmr_reg.sv hmk_ram_1r1w.sv hmk_inbuf_alloc.sv hmk_inbuf_alloc_prop.sv
prep -top hmk_inbuf_alloc_prop
memory_map
opt_clean

[files]
rtl/hmk_pkg.sv
rtl/prim/hmk_secded_enc.sv
rtl/prim/hmk_secded_dec.sv
rtl/prim/hmk_tmr_reg.sv
rtl/prim/hmk_ram_1r1w.sv
rtl/inbuf/hmk_inbuf_alloc.sv
dv/formal/hmk_inbuf_alloc_prop.sv
