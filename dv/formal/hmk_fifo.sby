# =============================================================================
# hmk_fifo.sby
# FIFO order, loss and status proof
# =============================================================================

[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -DFORMAL -G DEPTH=4 --top hmk_fifo_prop hmk_fifo.sv hmk_fifo_prop.sv
depth3: read_slang -DFORMAL -G DEPTH=3 --top hmk_fifo_prop hmk_fifo.sv hmk_fifo_prop.sv
prep -top hmk_fifo_prop
memory_map
opt_clean

[files]
rtl/prim/hmk_fifo.sv
dv/formal/hmk_fifo_prop.sv
