// =============================================================================
// hmk_link_replay_bind.sv
// Binds the replay checker into every link
// =============================================================================

bind hmk_link hmk_link_replay_chk u_replay_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .next_seq     (u_tx.state_q.next_seq),
    .ack_seq      (u_tx.state_q.ack),
    .send_seq     (u_tx.state_q.send_seq),
    .send_replay  (u_tx.send_replay),
    .replay_cancel(u_replay.present_cancel),
    .replay_body  (u_replay.present_body),
    .write_valid  (u_replay.write_valid),
    .write_seq    (u_replay.write_seq),
    .write_body   (u_replay.write_body)
);
