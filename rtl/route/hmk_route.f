rtl/route/hmk_costorder.sv
rtl/route/hmk_table_row.sv
rtl/route/hmk_table.sv
rtl/route/hmk_route.sv
