# =============================================================================
# hmk_rr_arb.sby
# Round-robin grant and wait bound proof
# =============================================================================

[tasks]
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -DFORMAL -G N=4 --top hmk_rr_arb_prop hmk_rr_arb.sv hmk_rr_arb_prop.sv
n5: read_slang -DFORMAL -G N=5 --top hmk_rr_arb_prop hmk_rr_arb.sv hmk_rr_arb_prop.sv
prep -top hmk_rr_arb_prop
memory_map
opt_clean

[files]
rtl/prim/hmk_rr_arb.sv
dv/formal/hmk_rr_arb_prop.sv
