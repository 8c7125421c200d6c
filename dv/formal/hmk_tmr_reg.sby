# =============================================================================
# hmk_tmr_reg.sby
# Voted register repair proof
# =============================================================================

[tasks]
width1
width16

[options]
mode prove

[engines]
abc pdr

[script]
width1: read_slang -DFORMAL -G WIDTH=1 --top hmk_tmr_reg_prop hmk_tmr_reg.sv hmk_tmr_reg_prop.sv
width16: read_slang -DFORMAL -G WIDTH=16 --top hmk_tmr_reg_prop hmk_tmr_reg.sv hmk_tmr_reg_prop.sv
prep -top hmk_tmr_reg_prop

[files]
rtl/prim/hmk_tmr_reg.sv
dv/formal/hmk_tmr_reg_prop.sv
