// =============================================================================
// hmk_link.sv
// Link port: receive, transmit, retry and bring-up
// =============================================================================

module hmk_link (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        rst_next_n,
    input  logic                                        rx_valid,
    input  hmk_pkg::link_word_t                         rx_word,
    output logic                                        tx_valid,
    output hmk_pkg::link_word_t                         tx_word,
           hmk_flit_if.source                           rx_flit,
           hmk_credit_if.sink                           return_credit,
           hmk_credit_if.source                         rx_credit,
           hmk_mirror_if.link                           mirror,
           hmk_txq_if.sink                              tx_flit,
           hmk_port_ctrl_if.link                        ctrl,
    input  logic                  [                7:0] heartbeat_period,
    input  logic                  [hmk_pkg::HINT_W-1:0] hint_tx,
    output logic                  [hmk_pkg::HINT_W-1:0] hint_rx,
    output hmk_pkg::link_events_t                       events,
    output logic                  [ hmk_pkg::SEQ_W-1:0] replay_unknown,
    output logic                  [ hmk_pkg::SEQ_W-1:0] rx_expected_number,
    output logic                                        rx_kept,
    output logic                  [hmk_pkg::WINDOW_GEN_W-1:0] window_generation,
    output logic                                        vote_corrected
);

  import hmk_pkg::*;

  // ---------------------------------------------------------------------------
  // Internal signals
  // ---------------------------------------------------------------------------

  logic                        link_up;
  logic                        link_dead;
  logic                        lost_state;
  logic                        retrain;

  logic      [      SEQ_W-1:0] rx_expected;
  logic                        rx_expected_kept;
  logic                        seq_accepted;
  logic                        nak_request;
  logic                        peer_ack_valid;
  logic      [      SEQ_W-1:0] peer_ack;
  logic                        peer_nak_valid;
  logic      [      SEQ_W-1:0] peer_nak_seq;
  logic                        peer_init_valid;
  logic                        peer_init_is_ack;
  logic      [       VC_W-1:0] peer_init_token;
  logic      [       VC_W-1:0] peer_init_echo;
  logic                        peer_init_kept;
  logic                        peer_seen;
  logic      [       VC_W-1:0] token;
  logic      [       VC_W-1:0] echo_token;
  init_msg_t                   peer_init;

  logic                        init_request;
  logic                        answer_request;
  logic                        apply_valid;
  logic                        apply_discard;
  logic                        apply_peer_lost;
  logic      [      SEQ_W-1:0] apply_seq;
  logic                        resume_error;
  logic                        discard_mode;
  logic                        resolve_mode;
  logic                        resolve_known;
  logic      [      SEQ_W-1:0] resolve_seq;
  logic                        rebase_valid;
  logic      [      SEQ_W-1:0] rebase_seq;

  logic                        rewind_valid;
  logic      [      SEQ_W-1:0] rewind_seq;
  logic      [      SEQ_W-1:0] next_seq;
  logic      [      SEQ_W-1:0] ack_seq;
  logic                        walk_idle;
  logic                        replay_valid;
  logic      [LINK_BODY_W-1:0] replay_body;
  logic                        replay_cancel;
  logic                        replay_take;
  logic                        replay_lost;
  logic                        write_valid;
  logic      [      SEQ_W-1:0] write_seq;

  logic                        crc_error;
  logic                        rx_protocol_error;
  logic                        tx_protocol_error;
  logic                        link_death;
  logic                        replay_event;
  logic                        truncated;
  logic                        unresolved;
  logic                        rx_vote_corrected;
  logic                        train_vote_corrected;
  logic                        tx_vote_corrected;
  logic                        replay_vote_corrected;
  logic                        ecc_corrected;
  logic                        ecc_uncorrectable;
  logic                        restart;
  logic                        restart_mismatch;
  logic                        restart_repaired;

  // ---------------------------------------------------------------------------
  // Port restart
  // ---------------------------------------------------------------------------

  // The link keeps its own voted restart, registered from the next restart,
  // and uses it for its state and its outputs alike. A transient on the next
  // restart then gives a whole one-cycle restart or none.
  hmk_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_restart (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (ctrl.restart_next),
      .q       (restart),
      .mismatch(restart_mismatch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_repaired <= 1'b0;
    end else begin
      restart_repaired <= restart_mismatch;
    end
  end

  // ---------------------------------------------------------------------------
  // Receiver
  // ---------------------------------------------------------------------------

  hmk_link_rx u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_next_n      (rst_next_n),
      .restart         (restart),
      .restart_next    (ctrl.restart_next),
      .link_up         (link_up),
      .rx_valid        (rx_valid),
      .rx_word         (rx_word),
      .heartbeat_period(heartbeat_period),
      .flit_valid      (rx_flit.valid),
      .flit_unchecked  (rx_flit.unchecked),
      .flit_vc         (rx_flit.vc),
      .flit            (rx_flit.flit),
      .credit_valid    (rx_credit.valid),
      .credit_vc       (rx_credit.vc),
      .expected        (rx_expected),
      .expected_kept   (rx_expected_kept),
      .seq_accepted    (seq_accepted),
      .peer_seen       (peer_seen),
      .nak_request     (nak_request),
      .peer_ack_valid  (peer_ack_valid),
      .peer_ack        (peer_ack),
      .peer_nak_valid  (peer_nak_valid),
      .peer_nak_seq    (peer_nak_seq),
      .peer_init_valid (peer_init_valid),
      .peer_init_is_ack(peer_init_is_ack),
      .peer_init_token (peer_init_token),
      .peer_init_echo  (peer_init_echo),
      .peer_init_kept  (peer_init_kept),
      .peer_init       (peer_init),
      .link_dead       (link_dead),
      .hint_rx         (hint_rx),
      .crc_error       (crc_error),
      .protocol_error  (rx_protocol_error),
      .link_death      (link_death),
      .vote_corrected  (rx_vote_corrected)
  );

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------

  hmk_link_train u_train (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_next_n      (rst_next_n),
      .restart         (restart),
      .restart_next    (ctrl.restart_next),
      .heartbeat_period(heartbeat_period),
      .peer_init_valid (peer_init_valid),
      .peer_init_is_ack(peer_init_is_ack),
      .peer_init_token (peer_init_token),
      .peer_init_echo  (peer_init_echo),
      .peer_init_kept  (peer_init_kept),
      .peer_init       (peer_init),
      .seq_accepted    (seq_accepted),
      .peer_seen       (peer_seen),
      .link_death      (link_death || ctrl.settle_death),
      .replay_lost     (replay_lost),
      .resume_error    (resume_error),
      .walk_idle       (walk_idle),
      .resolve_write   (ctrl.resolve_write),
      .resolve_write_known(ctrl.resolve_known),
      .resolve_write_seq(ctrl.resolve_expected),
      .resolve_write_generation(ctrl.resolve_generation),
      .tx_next_seq     (next_seq),
      .tx_ack_seq      (ack_seq),
      .link_up         (link_up),
      .lost_state      (lost_state),
      .token           (token),
      .echo_token      (echo_token),
      .init_request    (init_request),
      .answer_request  (answer_request),
      .apply_valid     (apply_valid),
      .apply_discard   (apply_discard),
      .apply_peer_lost (apply_peer_lost),
      .apply_seq       (apply_seq),
      .discard_mode    (discard_mode),
      .resolve_mode    (resolve_mode),
      .resolve_known   (resolve_known),
      .resolve_seq     (resolve_seq),
      .rebase_valid    (rebase_valid),
      .rebase_seq      (rebase_seq),
      .mirror_load     (mirror.load),
      .mirror_count    (mirror.count),
      .retrain         (retrain),
      .window_generation(window_generation),
      .vote_corrected  (train_vote_corrected)
  );

  // ---------------------------------------------------------------------------
  // Transmitter
  // ---------------------------------------------------------------------------

  hmk_link_tx u_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_next_n      (rst_next_n),
      .restart         (restart),
      .restart_next    (ctrl.restart_next),
      .link_up         (link_up),
      .heartbeat_period(heartbeat_period),
      .hint_tx         (hint_tx),
      .flit_valid      (tx_flit.valid),
      .flit_coming     (tx_flit.coming),
      .flit_vc         (tx_flit.vc),
      .flit            (tx_flit.flit),
      .flit_ready      (tx_flit.ready),
      .return_valid    (return_credit.valid),
      .return_vc       (return_credit.vc),
      .buffer_held     (ctrl.held),
      .rx_expected     (rx_expected),
      .rx_expected_kept(rx_expected_kept),
      .nak_request     (nak_request),
      .init_request    (init_request),
      .answer_request  (answer_request),
      .lost_state      (lost_state),
      .token           (token),
      .echo_token      (echo_token),
      .peer_ack_valid  (peer_ack_valid),
      .peer_ack        (peer_ack),
      .peer_nak_valid  (peer_nak_valid),
      .peer_nak_seq    (peer_nak_seq),
      .apply_valid     (apply_valid),
      .apply_discard   (apply_discard),
      .apply_peer_lost (apply_peer_lost),
      .apply_seq       (apply_seq),
      .resume_error    (resume_error),
      .rebase_valid    (rebase_valid),
      .rebase_seq      (rebase_seq),
      .rewind_valid    (rewind_valid),
      .rewind_seq      (rewind_seq),
      .next_seq        (next_seq),
      .ack_seq         (ack_seq),
      .replay_valid    (replay_valid),
      .replay_body     (replay_body),
      .replay_cancel   (replay_cancel),
      .replay_take     (replay_take),
      .tx_valid        (tx_valid),
      .tx_word         (tx_word),
      .write_valid     (write_valid),
      .write_seq       (write_seq),
      .replay_event    (replay_event),
      .protocol_error  (tx_protocol_error),
      .vote_corrected  (tx_vote_corrected)
  );

  // ---------------------------------------------------------------------------
  // Replay buffer
  // ---------------------------------------------------------------------------

  hmk_link_replay u_replay (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_valid      (write_valid),
      .write_seq        (write_seq),
      .write_body       (tx_word[LINK_BODY_W-1:0]),
      .rewind_valid     (rewind_valid),
      .rewind_seq       (rewind_seq),
      .end_seq          (next_seq),
      .take             (replay_take),
      .present_valid    (replay_valid),
      .present_body     (replay_body),
      .present_cancel   (replay_cancel),
      .lost             (replay_lost),
      .ack_seq          (ack_seq),
      .discard_mode     (discard_mode),
      .resolve_mode     (resolve_mode),
      .resolve_known    (resolve_known),
      .resolve_seq      (resolve_seq),
      .rebase_valid     (rebase_valid),
      .rebase_seq       (rebase_seq),
      .walk_idle        (walk_idle),
      .unknown          (replay_unknown),
      .truncated        (truncated),
      .unresolved       (unresolved),
      .ecc_corrected    (ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .vote_corrected   (replay_vote_corrected)
  );

  // ---------------------------------------------------------------------------
  // Port state and events
  // ---------------------------------------------------------------------------

  assign ctrl.link_up = link_up;
  assign ctrl.link_dead = link_dead;
  assign ctrl.link_retrain = retrain;

  assign events.crc_error = crc_error;
  assign events.replay = replay_event;
  assign events.link_death = link_death;
  assign events.retrain = retrain;
  assign events.replay_truncated = truncated;
  assign events.replay_unresolved = unresolved;
  assign events.ecc_corrected = ecc_corrected;
  assign events.ecc_uncorrectable = ecc_uncorrectable;
  assign events.protocol_error = rx_protocol_error || tx_protocol_error;

  assign rx_expected_number = rx_expected;
  assign rx_kept            = rx_expected_kept;
  assign vote_corrected           = rx_vote_corrected || train_vote_corrected || tx_vote_corrected
      || replay_vote_corrected || restart_repaired;

endmodule
