+define+HMK_MGMT_REAL_TABLE
rtl/hmk_pkg.sv
rtl/if/hmk_cfg_if.sv
rtl/if/hmk_port_ctrl_if.sv
rtl/if/hmk_timeout_if.sv
rtl/if/hmk_table_access_if.sv
rtl/if/hmk_lookup_if.sv
rtl/if/hmk_flit_if.sv
rtl/if/hmk_credit_if.sv
rtl/if/hmk_txq_if.sv
-f rtl/prim/hmk_prim.f
rtl/route/hmk_table_row.sv
rtl/route/hmk_table.sv
rtl/assert/hmk_table_chk.sv
rtl/assert/hmk_table_bind.sv
-f rtl/fault/hmk_fault.f
rtl/assert/hmk_fault_chk.sv
rtl/assert/hmk_fault_bind.sv
-f rtl/mgmt/hmk_mgmt.f
rtl/assert/hmk_mgmt_chk.sv
rtl/assert/hmk_mgmt_bind.sv
dv/unit/mgmt/hmk_mgmt_tb.sv
