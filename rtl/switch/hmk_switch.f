rtl/switch/hmk_vcalloc.sv
rtl/switch/hmk_swalloc.sv
rtl/switch/hmk_xbar.sv
rtl/switch/hmk_subswitch.sv
rtl/switch/hmk_column.sv
rtl/switch/hmk_credit_assign.sv
rtl/switch/hmk_xbar_hier.sv
rtl/switch/hmk_switch.sv
rtl/switch/hmk_buffer_claim.sv
rtl/switch/hmk_switch_large.sv
rtl/switch/hmk_outq_fifo.sv
rtl/switch/hmk_outq.sv
