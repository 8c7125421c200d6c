--output-groups 16
-f rtl/hmk_large.f
dv/unit/xbar_hier/tb_xbar_hier.sv
