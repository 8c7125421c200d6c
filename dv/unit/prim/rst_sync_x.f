rtl/hmk_pkg.sv
rtl/prim/hmk_rst_sync.sv
rtl/prim/hmk_rst_hold.sv
rtl/prim/hmk_rst_sync_voted.sv
rtl/prim/hmk_rst_leaf.sv
rtl/prim/hmk_rst_tree.sv
dv/unit/prim/rst_core_x_top.sv
