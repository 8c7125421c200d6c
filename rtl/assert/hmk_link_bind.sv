// =============================================================================
// hmk_link_bind.sv
// Binds the link checker into every link
// =============================================================================

bind hmk_link hmk_link_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .restart        (ctrl.restart),
    .link_up        (link_up),
    .link_death     (link_death),
    .discard_mode   (discard_mode),
    .rebase_valid   (rebase_valid),
    .next_seq       (u_tx.state_q.next_seq),
    .ack_seq        (u_tx.state_q.ack),
    .send_seq       (u_tx.state_q.send_seq),
    .pending        (u_tx.state_q.pending),
    .credit_attach  (u_tx.credit_attach),
    .credit_grant   (u_tx.credit_grant),
    .return_valid   (return_credit.valid),
    .return_vc      (return_credit.vc),
    .slot_send      (u_tx.slot_send),
    .send_replay    (u_tx.send_replay),
    .send_flit      (u_tx.send_flit),
    .send_null      (u_tx.send_null),
    .replay_block   (u_tx.state_q.replay_block),
    .present_valid  (u_replay.present_valid),
    .ram_write      (u_replay.write_valid),
    .ram_write_addr (u_replay.write_seq[SEQ_W-2:0]),
    .ram_read       (u_replay.read_enable),
    .ram_read_addr  (u_replay.read_addr),
    .flit_valid     (tx_flit.valid),
    .flit_ready     (tx_flit.ready),
    .flit_kind      (tx_flit.flit.kind),
    .rx_flit_valid  (rx_flit.valid),
    .rx_flit_kind   (rx_flit.flit.kind),
    .rx_credit_valid(rx_credit.valid),
    .mirror_load    (mirror.load),
    .tx_valid       (tx_valid),
    .tx_kind        (tx_word.kind),
    .tx_ctype       (hmk_pkg::ctrl_type_e'(tx_word.payload[47:45])),
    .tx_credit_valid(tx_word.credit_valid)
);
