# =============================================================================
# M019.sby
# Reset value of the in-band age bit written as 1
# =============================================================================

# The engine alone differs when an in-band request stands in the first cycle
# after a reset. Task engine compares the two engines with that request held
# low there, and task inband proves that hmk_mgmt_inband, which shares the
# core reset, never raises it there.

[tasks]
engine
inband

[options]
mode prove

[engines]
abc pdr

[script]
engine: read_slang --top hmk_mgmt_engine @gold@/rtl/hmk_pkg.sv @gold@/rtl/prim/hmk_tmr_reg.sv @gold@/rtl/mgmt/hmk_mgmt_pkg.sv @gold@/rtl/mgmt/hmk_mgmt_engine.sv
engine: prep -top hmk_mgmt_engine
engine: memory_map
engine: flatten
engine: rename hmk_mgmt_engine gold
engine: design -stash gold
engine: read_slang --top hmk_mgmt_engine @gate@/rtl/hmk_pkg.sv @gate@/rtl/prim/hmk_tmr_reg.sv @gate@/rtl/mgmt/hmk_mgmt_pkg.sv @gate@/rtl/mgmt/hmk_mgmt_engine.sv
engine: prep -top hmk_mgmt_engine
engine: memory_map
engine: flatten
engine: rename hmk_mgmt_engine gate
engine: design -stash gate
engine: design -copy-from gold -as gold gold
engine: design -copy-from gate -as gate gate
engine: miter -equiv -flatten gold gate miter
engine: read_verilog -formal @sby@/M019_top.v
engine: prep -top hmk_miter_engine
inband: read_slang --allow-toplevel-iface-ports --top hmk_mgmt_inband @gold@/rtl/hmk_pkg.sv @gold@/rtl/if/hmk_flit_if.sv @gold@/rtl/if/hmk_credit_if.sv @gold@/rtl/if/hmk_txq_if.sv @gold@/rtl/if/hmk_front_if.sv @gold@/rtl/if/hmk_lookup_if.sv @gold@/rtl/if/hmk_route_if.sv @gold@/rtl/if/hmk_xbar_if.sv @gold@/rtl/if/hmk_outcredit_if.sv @gold@/rtl/if/hmk_cfg_if.sv @gold@/rtl/if/hmk_table_access_if.sv @gold@/rtl/if/hmk_port_ctrl_if.sv @gold@/rtl/if/hmk_timeout_if.sv @gold@/rtl/if/hmk_mirror_if.sv @gold@/rtl/prim/hmk_tmr_reg.sv @gold@/rtl/mgmt/hmk_mgmt_pkg.sv @gold@/rtl/mgmt/hmk_mgmt_inband.sv
inband: prep -top hmk_mgmt_inband
inband: memory_map
inband: flatten
inband: rename hmk_mgmt_inband inband
inband: read_verilog -formal @sby@/M019_top.v
inband: prep -top hmk_inband_after_reset
flatten
setundef -undriven -anyseq
opt_clean
