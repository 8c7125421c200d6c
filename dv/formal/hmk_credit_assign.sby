# =============================================================================
# hmk_credit_assign.sby
# Downstream credit assignment and conservation proof
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 15

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL -DHMK_LARGE --top hmk_credit_assign_prop hmk_pkg.sv hmk_tmr_reg.sv hmk_rr_arb.sv hmk_credit_assign.sv hmk_credit_assign_prop.sv
prep -top hmk_credit_assign_prop
memory_map
opt_clean

[files]
rtl/hmk_pkg.sv
rtl/prim/hmk_tmr_reg.sv
rtl/prim/hmk_rr_arb.sv
rtl/switch/hmk_credit_assign.sv
dv/formal/hmk_credit_assign_prop.sv
