# =============================================================================
# M017.eqy
# Reset value of resume_error written as '0
# =============================================================================

[gold]
read_slang --allow-toplevel-iface-ports --top hmk_link_tx gold/rtl/hmk_pkg.sv gold/rtl/prim/hmk_tmr_reg.sv gold/rtl/prim/hmk_rr_arb.sv gold/rtl/prim/hmk_crc8.sv gold/rtl/prim/hmk_crc16.sv gold/rtl/link/hmk_link_tx.sv
prep -top hmk_link_tx

[gate]
read_slang --allow-toplevel-iface-ports --top hmk_link_tx gate/rtl/hmk_pkg.sv gate/rtl/prim/hmk_tmr_reg.sv gate/rtl/prim/hmk_rr_arb.sv gate/rtl/prim/hmk_crc8.sv gate/rtl/prim/hmk_crc16.sv gate/rtl/link/hmk_link_tx.sv
prep -top hmk_link_tx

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
