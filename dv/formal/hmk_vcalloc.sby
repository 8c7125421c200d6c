# =============================================================================
# hmk_vcalloc.sby
# Output VC ownership proof
# =============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top hmk_vcalloc_prop hmk_pkg.sv hmk_tmr_reg.sv hmk_vcalloc.sv hmk_vcalloc_prop.sv
prep -top hmk_vcalloc_prop
memory_map
opt_clean

[files]
rtl/hmk_pkg.sv
rtl/prim/hmk_tmr_reg.sv
rtl/switch/hmk_vcalloc.sv
dv/formal/hmk_vcalloc_prop.sv
