# =============================================================================
# M034.eqy
# Route state reset written as '0
# =============================================================================

# The mutant assigns '0 to an enum array, which slang accepts only relaxed
[gold]
read_slang --allow-toplevel-iface-ports --relax-enum-conversions --top hmk_route gold/rtl/hmk_pkg.sv gold/rtl/if/hmk_front_if.sv gold/rtl/if/hmk_lookup_if.sv gold/rtl/if/hmk_route_if.sv gold/rtl/if/hmk_timeout_if.sv gold/rtl/if/hmk_cfg_if.sv gold/rtl/route/hmk_route.sv
prep -top hmk_route

[gate]
read_slang --allow-toplevel-iface-ports --relax-enum-conversions --top hmk_route gate/rtl/hmk_pkg.sv gate/rtl/if/hmk_front_if.sv gate/rtl/if/hmk_lookup_if.sv gate/rtl/if/hmk_route_if.sv gate/rtl/if/hmk_timeout_if.sv gate/rtl/if/hmk_cfg_if.sv gate/rtl/route/hmk_route.sv
prep -top hmk_route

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
