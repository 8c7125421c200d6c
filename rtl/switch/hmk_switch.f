rtl/switch/hmk_vcalloc.sv
rtl/switch/hmk_swalloc.sv
rtl/switch/hmk_xbar.sv
rtl/switch/hmk_switch.sv
rtl/switch/hmk_outq.sv
