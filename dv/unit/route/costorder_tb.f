rtl/hmk_pkg.sv
rtl/if/hmk_cfg_if.sv
rtl/route/hmk_costorder.sv
dv/unit/route/costorder_tb.sv
