rtl/mgmt/hmk_mgmt_pkg.sv
rtl/mgmt/hmk_mgmt_counter.sv
rtl/mgmt/hmk_mgmt_counters.sv
rtl/mgmt/hmk_mgmt_table.sv
rtl/mgmt/hmk_mgmt_inband.sv
rtl/mgmt/hmk_mgmt_engine.sv
rtl/mgmt/hmk_mgmt_regs.sv
rtl/mgmt/hmk_mgmt.sv
