# =============================================================================
# hmk_age_arb.sby
# Oldest-first grant proof
# =============================================================================

[tasks]
n4
n6

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -DFORMAL -G N=4 --top hmk_age_arb_prop hmk_age_arb.sv hmk_age_arb_prop.sv
n6: read_slang -DFORMAL -G N=6 --top hmk_age_arb_prop hmk_age_arb.sv hmk_age_arb_prop.sv
prep -top hmk_age_arb_prop
memory_map
opt_clean

[files]
rtl/prim/hmk_age_arb.sv
dv/formal/hmk_age_arb_prop.sv
