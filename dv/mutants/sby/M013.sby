# =============================================================================
# M013.sby
# Table sequencer returns to idle by the value '0
# =============================================================================

# The mutant assigns '0 to an enum, which slang accepts only relaxed

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --allow-toplevel-iface-ports --relax-enum-conversions --top hmk_mgmt_table @gold@/rtl/hmk_pkg.sv @gold@/rtl/if/hmk_flit_if.sv @gold@/rtl/if/hmk_credit_if.sv @gold@/rtl/if/hmk_txq_if.sv @gold@/rtl/if/hmk_front_if.sv @gold@/rtl/if/hmk_lookup_if.sv @gold@/rtl/if/hmk_route_if.sv @gold@/rtl/if/hmk_xbar_if.sv @gold@/rtl/if/hmk_outcredit_if.sv @gold@/rtl/if/hmk_cfg_if.sv @gold@/rtl/if/hmk_table_access_if.sv @gold@/rtl/if/hmk_port_ctrl_if.sv @gold@/rtl/if/hmk_timeout_if.sv @gold@/rtl/if/hmk_mirror_if.sv @gold@/rtl/prim/hmk_tmr_reg.sv @gold@/rtl/mgmt/hmk_mgmt_table.sv
prep -top hmk_mgmt_table
memory_map
flatten
rename hmk_mgmt_table gold
design -stash gold
read_slang --allow-toplevel-iface-ports --relax-enum-conversions --top hmk_mgmt_table @gate@/rtl/hmk_pkg.sv @gate@/rtl/if/hmk_flit_if.sv @gate@/rtl/if/hmk_credit_if.sv @gate@/rtl/if/hmk_txq_if.sv @gate@/rtl/if/hmk_front_if.sv @gate@/rtl/if/hmk_lookup_if.sv @gate@/rtl/if/hmk_route_if.sv @gate@/rtl/if/hmk_xbar_if.sv @gate@/rtl/if/hmk_outcredit_if.sv @gate@/rtl/if/hmk_cfg_if.sv @gate@/rtl/if/hmk_table_access_if.sv @gate@/rtl/if/hmk_port_ctrl_if.sv @gate@/rtl/if/hmk_timeout_if.sv @gate@/rtl/if/hmk_mirror_if.sv @gate@/rtl/prim/hmk_tmr_reg.sv @gate@/rtl/mgmt/hmk_mgmt_table.sv
prep -top hmk_mgmt_table
memory_map
flatten
rename hmk_mgmt_table gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
read_verilog -formal @sby@/miter_reset.v
prep -top hmk_miter_reset
flatten
setundef -undriven -anyseq
opt_clean
