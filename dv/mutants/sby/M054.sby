# =============================================================================
# M054.sby
# Reset value of peer_accepted written as 1
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top hmk_link_train @gold@/rtl/hmk_pkg.sv @gold@/rtl/prim/hmk_tmr_reg.sv @gold@/rtl/link/hmk_link_train.sv
prep -top hmk_link_train
memory_map
flatten
rename hmk_link_train gold
design -stash gold
read_slang --top hmk_link_train @gate@/rtl/hmk_pkg.sv @gate@/rtl/prim/hmk_tmr_reg.sv @gate@/rtl/link/hmk_link_train.sv
prep -top hmk_link_train
memory_map
flatten
rename hmk_link_train gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
read_verilog -formal @sby@/miter_reset.v
prep -top hmk_miter_reset
flatten
setundef -undriven -anyseq
opt_clean
