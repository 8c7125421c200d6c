rtl/hmk_pkg.sv
rtl/if/hmk_flit_if.sv
rtl/if/hmk_credit_if.sv
rtl/if/hmk_mirror_if.sv
rtl/if/hmk_txq_if.sv
rtl/if/hmk_port_ctrl_if.sv
-f rtl/prim/hmk_prim.f
rtl/link/hmk_link_rx.sv
rtl/link/hmk_link_tx.sv
rtl/link/hmk_link_replay.sv
rtl/link/hmk_link_train.sv
rtl/link/hmk_link.sv
rtl/assert/hmk_link_chk.sv
rtl/assert/hmk_link_bind.sv
rtl/assert/hmk_link_replay_chk.sv
rtl/assert/hmk_link_replay_bind.sv
+incdir+dv/unit/link
dv/common/hmk_link_bfm_pkg.sv
dv/common/hmk_serializer_model.sv
dv/common/hmk_flit_source.sv
dv/common/hmk_flit_sink.sv
dv/common/hmk_credit_monitor.sv
dv/unit/link/tb_link.sv
