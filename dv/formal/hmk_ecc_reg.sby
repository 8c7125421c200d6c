# =============================================================================
# hmk_ecc_reg.sby
# Coded register correction and write-back proof
# =============================================================================

[tasks]
width4
width11

[options]
mode prove

[engines]
abc pdr

[script]
width4: read_slang -DFORMAL -G WIDTH=4 --top hmk_ecc_reg_prop hmk_pkg.sv hmk_secded_enc.sv hmk_secded_dec.sv hmk_ecc_reg.sv hmk_ecc_reg_prop.sv
width11: read_slang -DFORMAL -G WIDTH=11 --top hmk_ecc_reg_prop hmk_pkg.sv hmk_secded_enc.sv hmk_secded_dec.sv hmk_ecc_reg.sv hmk_ecc_reg_prop.sv
prep -top hmk_ecc_reg_prop

[files]
rtl/hmk_pkg.sv
rtl/prim/hmk_secded_enc.sv
rtl/prim/hmk_secded_dec.sv
rtl/prim/hmk_ecc_reg.sv
dv/formal/hmk_ecc_reg_prop.sv
