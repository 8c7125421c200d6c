// One make job, because the generated hierarchical makefile verilates the
// router once per target of one rule, and two jobs ran both at once into the
// same folder and left an unusable precompiled header.
--hierarchical
-CFLAGS -O0
+incdir+dv/fabric
--build-jobs 1
dv/fabric/hmk_fabric_tb.vlt
-f rtl/hmk_small.f
-f rtl/hmk_assert.f
dv/fabric/hmk_fabric_preset.sv
dv/fabric/hmk_fabric_head_upset.sv
dv/top/hmk_top_regs_pkg.sv
dv/top/hmk_top_tb_pkg.sv
dv/top/hmk_top_apb_if.sv
dv/top/hmk_top_serializer.sv
dv/top/hmk_top_endpoint.sv
dv/common/hmk_credit_monitor.sv
dv/fabric/hmk_fabric_tb_pkg.sv
dv/fabric/hmk_fabric_tb.sv
