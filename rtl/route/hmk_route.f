rtl/route/hmk_costorder.sv
rtl/route/hmk_table.sv
rtl/route/hmk_route.sv
