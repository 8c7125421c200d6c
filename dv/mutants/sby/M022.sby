# =============================================================================
# M022.sby
# Escape bit written as 1 when a lookup is issued
# =============================================================================

# The three copies of each voted register are merged into one before the
# miter is built. No upset is injected and both designs start in reset, so
# the copies always hold the same value, and the proof ends far sooner.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-toplevel-iface-ports --top hmk_route @gold@/rtl/hmk_pkg.sv @gold@/rtl/if/hmk_flit_if.sv @gold@/rtl/if/hmk_credit_if.sv @gold@/rtl/if/hmk_txq_if.sv @gold@/rtl/if/hmk_front_if.sv @gold@/rtl/if/hmk_lookup_if.sv @gold@/rtl/if/hmk_route_if.sv @gold@/rtl/if/hmk_xbar_if.sv @gold@/rtl/if/hmk_outcredit_if.sv @gold@/rtl/if/hmk_cfg_if.sv @gold@/rtl/if/hmk_table_access_if.sv @gold@/rtl/if/hmk_port_ctrl_if.sv @gold@/rtl/if/hmk_timeout_if.sv @gold@/rtl/if/hmk_mirror_if.sv @gold@/rtl/prim/hmk_tmr_reg.sv @gold@/rtl/route/hmk_route.sv
prep -top hmk_route
memory_map
flatten
attrmap -remove keep
opt -full
rename hmk_route gold
design -stash gold
read_slang --allow-toplevel-iface-ports --top hmk_route @gate@/rtl/hmk_pkg.sv @gate@/rtl/if/hmk_flit_if.sv @gate@/rtl/if/hmk_credit_if.sv @gate@/rtl/if/hmk_txq_if.sv @gate@/rtl/if/hmk_front_if.sv @gate@/rtl/if/hmk_lookup_if.sv @gate@/rtl/if/hmk_route_if.sv @gate@/rtl/if/hmk_xbar_if.sv @gate@/rtl/if/hmk_outcredit_if.sv @gate@/rtl/if/hmk_cfg_if.sv @gate@/rtl/if/hmk_table_access_if.sv @gate@/rtl/if/hmk_port_ctrl_if.sv @gate@/rtl/if/hmk_timeout_if.sv @gate@/rtl/if/hmk_mirror_if.sv @gate@/rtl/prim/hmk_tmr_reg.sv @gate@/rtl/route/hmk_route.sv
prep -top hmk_route
memory_map
flatten
attrmap -remove keep
opt -full
rename hmk_route gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
read_verilog -formal @sby@/miter_reset.v
prep -top hmk_miter_reset
flatten
setundef -undriven -anyseq
opt_clean
