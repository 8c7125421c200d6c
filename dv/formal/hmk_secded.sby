# =============================================================================
# hmk_secded.sby
# SEC-DED correction, detection and prefix proof
# =============================================================================

[tasks]
pointer
wide

[options]
mode prove

[engines]
abc pdr

[script]
pointer: read_slang -DFORMAL -G DATA_W=9 -G LONG_W=11 --top hmk_secded_prop hmk_pkg.sv hmk_secded_enc.sv hmk_secded_dec.sv hmk_secded_prop.sv
wide: read_slang -DFORMAL -G DATA_W=32 -G LONG_W=57 --top hmk_secded_prop hmk_pkg.sv hmk_secded_enc.sv hmk_secded_dec.sv hmk_secded_prop.sv
prep -top hmk_secded_prop

[files]
rtl/hmk_pkg.sv
rtl/prim/hmk_secded_enc.sv
rtl/prim/hmk_secded_dec.sv
dv/formal/hmk_secded_prop.sv
