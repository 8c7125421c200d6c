rtl/fault/hmk_fault_timeout.sv
rtl/fault/hmk_fault.sv
