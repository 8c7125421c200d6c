# =============================================================================
# M029.eqy
# Reset value of irq_q written as '0
# =============================================================================

[gold]
read_slang --allow-toplevel-iface-ports --top hmk_mgmt gold/rtl/hmk_pkg.sv gold/rtl/if/hmk_table_access_if.sv gold/rtl/if/hmk_cfg_if.sv gold/rtl/if/hmk_flit_if.sv gold/rtl/if/hmk_credit_if.sv gold/rtl/if/hmk_txq_if.sv gold/rtl/prim/hmk_secded_enc.sv gold/rtl/prim/hmk_secded_dec.sv gold/rtl/prim/hmk_fifo.sv gold/rtl/prim/hmk_tmr_reg.sv gold/rtl/prim/hmk_rr_arb.sv gold/rtl/mgmt/hmk_mgmt_counter.sv gold/rtl/mgmt/hmk_mgmt_counters.sv gold/rtl/mgmt/hmk_mgmt_table.sv gold/rtl/mgmt/hmk_mgmt_inband.sv gold/rtl/mgmt/hmk_mgmt.sv
prep -top hmk_mgmt

[gate]
read_slang --allow-toplevel-iface-ports --top hmk_mgmt gate/rtl/hmk_pkg.sv gate/rtl/if/hmk_table_access_if.sv gate/rtl/if/hmk_cfg_if.sv gate/rtl/if/hmk_flit_if.sv gate/rtl/if/hmk_credit_if.sv gate/rtl/if/hmk_txq_if.sv gate/rtl/prim/hmk_secded_enc.sv gate/rtl/prim/hmk_secded_dec.sv gate/rtl/prim/hmk_fifo.sv gate/rtl/prim/hmk_tmr_reg.sv gate/rtl/prim/hmk_rr_arb.sv gate/rtl/mgmt/hmk_mgmt_counter.sv gate/rtl/mgmt/hmk_mgmt_counters.sv gate/rtl/mgmt/hmk_mgmt_table.sv gate/rtl/mgmt/hmk_mgmt_inband.sv gate/rtl/mgmt/hmk_mgmt.sv
prep -top hmk_mgmt

# Cut only at ports and registers to keep the partition count small
[match *]
nodefault
gold-match *_q

# Plain SAT stalls on wide XOR trees, which abc merges structurally
[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
