rtl/link/hmk_link_rx.sv
rtl/link/hmk_link_tx.sv
rtl/link/hmk_link_replay.sv
rtl/link/hmk_link_train.sv
rtl/link/hmk_link.sv
