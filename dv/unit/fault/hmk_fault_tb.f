rtl/hmk_pkg.sv
rtl/if/hmk_cfg_if.sv
rtl/if/hmk_port_ctrl_if.sv
rtl/if/hmk_timeout_if.sv
-f rtl/prim/hmk_prim.f
-f rtl/fault/hmk_fault.f
rtl/assert/hmk_fault_chk.sv
rtl/assert/hmk_fault_bind.sv
dv/unit/fault/hmk_fault_tb.sv
