// =============================================================================
// hmk_link_tx.sv
// Link transmitter word selection, sequencing and credits
// =============================================================================

module hmk_link_tx
  import hmk_pkg::*;
#(
    parameter int unsigned ACK_BATCH  = 32,
    parameter int unsigned ACK_BUDGET = 124
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     rst_next_n,
    input  logic                                     restart,
    input  logic                                     restart_next,
    input  logic                                     link_up,
    input  logic       [            7:0]             heartbeat_period,
    input  logic       [     HINT_W-1:0]             hint_tx,
    input  logic                                     flit_valid,
    input  logic                                     flit_coming,
    input  logic       [       VC_W-1:0]             flit_vc,
    input  flit_t                                    flit,
    output logic                                     flit_ready,
    input  logic                                     return_valid,
    input  logic       [       VC_W-1:0]             return_vc,
    input  logic       [    NUM_VCS-1:0][HELD_W-1:0] buffer_held,
    input  logic       [      SEQ_W-1:0]             rx_expected,
    input  logic                                     rx_expected_kept,
    input  logic                                     nak_request,
    input  logic                                     init_request,
    input  logic                                     answer_request,
    input  logic                                     lost_state,
    input  logic       [       VC_W-1:0]             token,
    input  logic       [       VC_W-1:0]             echo_token,
    input  logic                                     peer_ack_valid,
    input  logic       [      SEQ_W-1:0]             peer_ack,
    input  logic                                     peer_nak_valid,
    input  logic       [      SEQ_W-1:0]             peer_nak_seq,
    input  logic                                     apply_valid,
    input  logic                                     apply_discard,
    input  logic                                     apply_peer_lost,
    input  logic       [      SEQ_W-1:0]             apply_seq,
    output logic                                     resume_error,
    input  logic                                     rebase_valid,
    input  logic       [      SEQ_W-1:0]             rebase_seq,
    output logic                                     rewind_valid,
    output logic       [      SEQ_W-1:0]             rewind_seq,
    output logic       [      SEQ_W-1:0]             next_seq,
    output logic       [      SEQ_W-1:0]             ack_seq,
    input  logic                                     replay_valid,
    input  logic       [LINK_BODY_W-1:0]             replay_body,
    input  logic                                     replay_cancel,
    output logic                                     replay_take,
    output logic                                     tx_valid,
    output link_word_t                               tx_word,
    output logic                                     write_valid,
    output logic       [      SEQ_W-1:0]             write_seq,
    output logic                                     replay_event,
    output logic                                     protocol_error,
    output logic                                     vote_corrected
);

  localparam int unsigned HEARTBEAT_W = 9;
  localparam int unsigned LOOP_W = 7;
  localparam int unsigned BATCH_W = $clog2(ACK_BATCH + 1);

  typedef enum logic [1:0] {
    SLOT_LINK,
    SLOT_REPLAY,
    SLOT_INIT
  } slot_e;

  typedef struct packed {
    logic [SEQ_W-1:0]               next_seq;
    logic [SEQ_W-1:0]               send_seq;
    logic [SEQ_W-1:0]               ack;
    logic [SEQ_W-1:0]               last_ack_sent;
    logic                           nak_pending;
    logic                           replay_request;
    logic                           replay_block;
    logic                           answer_pending;
    logic                           init_pending;
    logic                           slot_valid;
    logic                           rewind_pending;
    logic [SEQ_W-1:0]               rewind_seq;
    logic                           data_since_control;
    slot_e                          slot_type;
    logic [HEARTBEAT_W-1:0]         since_control;
    logic [NUM_VCS-1:0][HELD_W-1:0] pending;
    logic                           probe_valid;
    logic [SEQ_W-1:0]               probe_seq;
    logic [LOOP_W-1:0]              probe_age;
    logic                           loop_valid;
    logic [LOOP_W-1:0]              loop_cycles;
    logic [BATCH_W-1:0]             ack_batch;
    logic                           ack_held;
  } tx_state_t;

  localparam int unsigned STATE_W = $bits(tx_state_t);

  tx_state_t state_q;
  tx_state_t state_d;
  logic      state_mismatch;

  localparam tx_state_t RESET_STATE = '{ack_batch: BATCH_W'(ACK_BATCH), slot_type: SLOT_LINK, default: '0};

  hmk_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(RESET_STATE)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (state_d),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  // INIT and INIT_ACK carry the training token in vc, the kept flag in
  // credit_valid and the token of the answered INIT in credit_vc. All three
  // are covered by the CRC-8 with context 0.
  typedef struct packed {
    logic [VC_W-1:0]  slot_token;
    logic [VC_W-1:0]  slot_echo;
    logic             slot_kept;
    logic             snapshot_kept;
    init_msg_t        snapshot;
    logic             write_valid;
    logic [SEQ_W-1:0] write_seq;
    logic             replay_event;
    logic             protocol_error;
    logic             resume_error;
  } tx_held_t;

  tx_held_t held_q;
  tx_held_t held_d;
  logic     held_mismatch;

  // ---------------------------------------------------------------------------
  // Word selection
  // ---------------------------------------------------------------------------

  logic               slot_send;
  logic               replay_active;
  logic               window_open;
  logic               new_allowed;
  logic               send_flit;
  logic               send_null;
  logic               send_replay;
  logic [NUM_VCS-1:0] credit_request;
  logic [NUM_VCS-1:0] credit_grant;
  logic               credit_attach;
  logic [   VC_W-1:0] credit_grant_vc;
  logic [  SEQ_W-1:0] occupancy;

  assign occupancy = state_q.next_seq - state_q.ack;
  assign window_open = (occupancy < SEQ_W'(REPLAY_DEPTH));
  assign slot_send = state_q.slot_valid && !restart;
  assign replay_active = (state_q.send_seq != state_q.next_seq);

  // The up flag is low in every restart cycle, so flit_ready takes no
  // restart term and leaves registered state only
  assign new_allowed = link_up && !state_q.slot_valid && !replay_active
      && !state_q.replay_block && window_open;
  assign send_flit = new_allowed && flit_valid;
  assign send_replay = link_up && !state_q.slot_valid && replay_active
      && !state_q.replay_block && !state_q.rewind_pending && replay_valid;
  assign replay_take = send_replay;

  assign flit_ready = new_allowed;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_credit_request
    assign credit_request[v] = (state_q.pending[v] != '0);
  end

  hmk_rr_arb #(
      .N(NUM_VCS)
  ) u_credit_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (credit_request),
      .advance(credit_attach),
      .gnt    (credit_grant)
  );

  always_comb begin
    credit_grant_vc = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (credit_grant[v]) begin
        credit_grant_vc = VC_W'(v);
      end
    end
  end

  assign send_null     = new_allowed && !flit_valid && (|credit_request);
  assign credit_attach = (send_flit || send_null) && (|credit_request);

  // ---------------------------------------------------------------------------
  // Word assembly and CRC
  // ---------------------------------------------------------------------------

  logic       [CTRL_BODY_W+CRC16_W-1:0] slot_payload_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The CRC field is filled in after the CRC is computed over the body
  link_word_t                           flit_body;
  link_word_t                           flit_fields;
  link_word_t                           credit_fields;
  link_word_t                           other_body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [              SEQ_W-1:0] other_context;
  logic       [              CRC_W-1:0] flit_crc;
  logic       [              CRC_W-1:0] fields_crc;
  logic       [              CRC_W-1:0] credit_crc;
  logic       [              CRC_W-1:0] other_crc;
  logic                                 other_valid;

  // A flit word and every other word are built and checked apart, and
  // send_flit picks one at the register. The flit valid then meets only the
  // last select. The CRC is linear, so the part over the flit fields is
  // added last to the part over the sequence and credit fields.
  always_comb begin
    flit_fields                = '0;
    flit_fields.kind           = flit.kind;
    flit_fields.vc             = flit_vc;
    flit_fields.payload        = flit.data;

    credit_fields              = '0;
    credit_fields.credit_valid = credit_attach;
    credit_fields.credit_vc    = credit_grant_vc;
  end

  assign flit_body = flit_fields | credit_fields;

  always_comb begin
    other_body = '0;
    if (slot_send) begin
      other_body.kind         = KIND_CONTROL;
      other_body.vc           = held_q.slot_token;
      other_body.credit_valid = held_q.slot_kept;
      other_body.credit_vc    = held_q.slot_echo;
      other_body.payload      = slot_payload_q;
    end else if (send_replay) begin
      other_body[LINK_BODY_W-1:0] = replay_body;
    end else begin
      other_body.kind         = KIND_NULL;
      other_body.credit_valid = credit_attach;
      other_body.credit_vc    = credit_grant_vc;
    end
  end

  assign other_context = (slot_send && (state_q.slot_type == SLOT_INIT)) ? '0 : state_q.send_seq;

  hmk_crc8 u_fields_crc (
      .seq_context('0),
      .body       (flit_fields[LINK_BODY_W-1:0]),
      .crc        (fields_crc)
  );

  hmk_crc8 u_credit_crc (
      .seq_context(state_q.send_seq),
      .body       (credit_fields[LINK_BODY_W-1:0]),
      .crc        (credit_crc)
  );

  assign flit_crc = fields_crc ^ credit_crc;

  hmk_crc8 u_other_crc (
      .seq_context(other_context),
      .body       (other_body[LINK_BODY_W-1:0]),
      .crc        (other_crc)
  );

  // ---------------------------------------------------------------------------
  // Transmit register
  // ---------------------------------------------------------------------------

  logic tx_valid_d;
  logic tx_valid_q;
  logic tx_word_load;
  logic write_valid_d;

  // A replayed word with a non-zero syndrome is cancelled here and sent
  // corrected from the fix register in a later cycle. An empty word is sent
  // only when no flit is, so other_valid leaves out the flit valid.
  assign other_valid   = slot_send || (send_replay && !replay_cancel)
      || (new_allowed && (|credit_request));
  assign tx_valid_d = send_flit || other_valid;
  assign write_valid_d = send_flit || send_null;

  // The word register loads in every cycle that may send, whether a word
  // goes or not, so its enable does not wait for the flit valid. The pins
  // ignore the word while tx_valid is low.
  assign tx_word_load = new_allowed || slot_send || send_replay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
    end else begin
      tx_valid_q <= tx_valid_d && !restart_next && rst_next_n;
    end
  end

  // Cleared a cycle ahead of a reset or restart, so the pins are quiet from
  // its first cycle
  assign tx_valid = tx_valid_q;

  always_ff @(posedge clk) begin
    if (tx_word_load) begin
      tx_word <= send_flit ? {flit_crc, flit_body[LINK_BODY_W-1:0]}
                           : {other_crc, other_body[LINK_BODY_W-1:0]};
    end
  end

  assign write_valid = held_q.write_valid;
  assign write_seq   = held_q.write_seq;

  // ---------------------------------------------------------------------------
  // Control slot
  // ---------------------------------------------------------------------------

  logic                        slot_free;
  logic                        load_nak;
  logic                        load_replay;
  logic                        load_answer;
  logic                        load_init;
  logic                        load_ack;
  logic                        load_any;
  logic      [      SEQ_W-1:0] ack_lag;
  logic                        heartbeat_due;
  logic                        ack_due;
  logic                        tail_due;
  logic                        ack_hold;
  /* verilator lint_off UNUSEDSIGNAL */
  // The CRC-16 field is computed from the chosen body below
  ctrl_msg_t                   link_msg;
  init_msg_t                   init_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [CTRL_BODY_W-1:0] slot_body;
  logic      [    CRC16_W-1:0] slot_crc16;

  assign slot_free = !state_q.slot_valid || slot_send;
  assign ack_lag = rx_expected - state_q.last_ack_sent;
  // Due two cycles before half the period runs out, so that a word held for
  // one cycle still keeps the half period. Two heartbeats a period keep a
  // drop of three periods inside the death time of the receiver.
  assign heartbeat_due = (state_q.since_control + HEARTBEAT_W'(2)
      >= HEARTBEAT_W'(heartbeat_period >> 1));
  assign ack_due       = (ack_lag != '0) && ((ack_lag >= SEQ_W'(state_q.ack_batch))
      || (state_q.since_control >= HEARTBEAT_W'(state_q.ack_batch)));

  // After a burst of data words an ACK follows in the first free cycle. Its
  // context reveals a lost last word without waiting for the heartbeat.
  assign tail_due = state_q.data_since_control && !flit_valid && !replay_active
      && !(|credit_request);

  // An ACK or heartbeat loaded in the cycle before a flit arrives would go out
  // ahead of it and cost the flit a cycle, so it waits one cycle. It never
  // waits twice in a row, which keeps the heartbeat and ACK cadence.
  assign ack_hold = flit_coming && !flit_valid && !state_q.ack_held;

  always_comb begin
    load_nak    = 1'b0;
    load_replay = 1'b0;
    load_answer = 1'b0;
    load_init   = 1'b0;
    load_ack    = 1'b0;
    if (slot_free && !restart) begin
      if (link_up) begin
        if (state_q.nak_pending) begin
          load_nak = 1'b1;
        end else if (state_q.replay_request) begin
          load_replay = 1'b1;
        end else if (state_q.answer_pending) begin
          load_answer = 1'b1;
        end else if ((ack_due || heartbeat_due || tail_due) && !ack_hold) begin
          load_ack = 1'b1;
        end
      end else if (state_q.answer_pending) begin
        load_answer = 1'b1;
      end else if (state_q.init_pending) begin
        load_init = 1'b1;
      end
    end
  end

  assign load_any = load_nak || load_replay || load_answer || load_init || load_ack;

  always_comb begin
    link_msg       = '0;
    link_msg.ack   = rx_expected;
    link_msg.seq   = load_nak ? rx_expected : (load_replay ? state_q.send_seq : '0);
    link_msg.hint  = hint_tx;
    link_msg.ctype = load_nak ? CTRL_NAK : (load_replay ? CTRL_REPLAY : CTRL_ACK);

    // Once up, answers repeat the contents the link came up with
    if (link_up) begin
      init_msg = held_q.snapshot;
    end else begin
      init_msg            = '0;
      init_msg.expected   = rx_expected;
      init_msg.lost_state = lost_state;
      // A credit presented this cycle has left the buffer count but is not
      // pending yet, so it is added here.
      for (int v = 0; v < NUM_VCS; v++) begin
        init_msg.held[v] = buffer_held[v] + state_q.pending[v]
            + HELD_W'(return_valid && !restart && (return_vc == VC_W'(v)));
      end
    end
    init_msg.ctype = load_answer ? CTRL_INIT_ACK : CTRL_INIT;

    if (load_answer || load_init) begin
      slot_body = init_msg[CTRL_BODY_W-1:0];
    end else begin
      slot_body = link_msg[CTRL_BODY_W-1:0];
    end
  end

  hmk_crc16 u_crc16 (
      .data(slot_body),
      .crc (slot_crc16)
  );

  // The payload carries its own CRC-16, so the peer finds an upset in it.
  // The header fields and the snapshot below are sent under a fresh CRC and
  // are voted instead.
  always_ff @(posedge clk) begin
    if (load_any) begin
      slot_payload_q <= {slot_crc16, slot_body};
    end
  end

  // ---------------------------------------------------------------------------
  // Acknowledge, NAK and retrain handling
  // ---------------------------------------------------------------------------

  logic             ack_in_window;
  logic             nak_in_window;
  logic             apply_in_window;
  logic             nak_accept;
  logic             resume_accept;
  logic             ack_skip;
  logic             rewind_now;
  logic [SEQ_W-1:0] rewind_target;
  logic [SEQ_W-1:0] send_distance;
  logic [SEQ_W-1:0] window_size;

  assign window_size = state_q.next_seq - state_q.ack;
  assign ack_in_window = (SEQ_W'(peer_ack - state_q.ack) <= window_size);
  assign nak_in_window = (SEQ_W'(peer_nak_seq - state_q.ack) <= window_size);
  assign apply_in_window = (SEQ_W'(apply_seq - state_q.ack) <= window_size);

  assign nak_accept = link_up && peer_nak_valid && nak_in_window;
  assign resume_accept = apply_valid && !apply_discard && apply_in_window;

  // An acknowledgement past the replay point skips words the peer already has
  assign send_distance = state_q.next_seq - state_q.send_seq;
  assign ack_skip      = link_up && peer_ack_valid && ack_in_window
      && (SEQ_W'(peer_ack - state_q.send_seq) != '0)
      && (SEQ_W'(peer_ack - state_q.send_seq) <= send_distance);

  // The replay buffer sees a rewind a cycle later, and no replayed word is
  // taken in between, to keep the window compare off the RAM read path.
  assign rewind_now = nak_accept || resume_accept || ack_skip;
  assign rewind_target = resume_accept ? apply_seq : (nak_accept ? peer_nak_seq : peer_ack);
  assign rewind_valid = state_q.rewind_pending;
  assign rewind_seq = state_q.rewind_seq;
  assign next_seq = state_q.next_seq;
  assign ack_seq = state_q.ack;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;

    // Sequence pointers
    if (write_valid_d) begin
      state_d.next_seq = state_q.next_seq + SEQ_W'(1);
    end
    if (write_valid_d || (send_replay && !replay_cancel)) begin
      state_d.send_seq = state_q.send_seq + SEQ_W'(1);
    end
    if (link_up && peer_ack_valid && ack_in_window) begin
      state_d.ack = peer_ack;
    end
    state_d.rewind_pending = rewind_now;
    state_d.rewind_seq     = rewind_target;
    if (rewind_now) begin
      state_d.send_seq = rewind_target;
    end
    // A peer that kept its state has every word before its expected number
    if (apply_valid && !apply_peer_lost && apply_in_window) begin
      state_d.ack      = apply_seq;
      state_d.send_seq = apply_seq;
    end
    if (rebase_valid) begin
      state_d.next_seq = rebase_seq;
      state_d.send_seq = rebase_seq;
      state_d.ack      = rebase_seq;
    end

    // Control requests
    if (load_nak) begin
      state_d.nak_pending = 1'b0;
    end
    if (nak_request) begin
      state_d.nak_pending = 1'b1;
    end

    if (load_replay) begin
      state_d.replay_request = 1'b0;
    end
    if (slot_send && (state_q.slot_type == SLOT_REPLAY) && !state_q.replay_request) begin
      state_d.replay_block = 1'b0;
    end
    if (nak_accept) begin
      state_d.replay_request = 1'b1;
      state_d.replay_block   = 1'b1;
    end

    if (load_answer) begin
      state_d.answer_pending = 1'b0;
    end
    if (answer_request) begin
      state_d.answer_pending = 1'b1;
    end

    if (load_init) begin
      state_d.init_pending = 1'b0;
    end
    if (init_request) begin
      state_d.init_pending = 1'b1;
    end

    if (!link_up) begin
      state_d.nak_pending    = 1'b0;
      state_d.replay_request = 1'b0;
      state_d.replay_block   = 1'b0;
    end

    // Slot
    if (load_any) begin
      state_d.slot_valid = 1'b1;
      if (load_answer || load_init) begin
        state_d.slot_type = SLOT_INIT;
      end else if (load_replay) begin
        state_d.slot_type = SLOT_REPLAY;
      end else begin
        state_d.slot_type = SLOT_LINK;
      end
    end else if (slot_send) begin
      state_d.slot_valid = 1'b0;
    end

    if (load_nak || load_replay || load_ack) begin
      state_d.last_ack_sent = rx_expected;
    end

    state_d.ack_held = slot_free && !restart && link_up && !load_any && ack_hold
        && (ack_due || heartbeat_due || tail_due);

    if (load_any) begin
      state_d.data_since_control = 1'b0;
    end else if (write_valid_d || send_replay) begin
      state_d.data_since_control = 1'b1;
    end

    if (load_any) begin
      state_d.since_control = '0;
    end else if (state_q.since_control != '1) begin
      state_d.since_control = state_q.since_control + HEARTBEAT_W'(1);
    end

    // Loop probe. One word at a time is timed from its send to the cycle its
    // acknowledgement frees the window, and the shortest time is kept.
    if (!link_up) begin
      state_d.probe_valid = 1'b0;
      state_d.loop_valid  = 1'b0;
    end else if (state_q.probe_valid) begin
      if (SEQ_W'(state_q.probe_seq - state_q.ack) >= window_size) begin
        state_d.probe_valid = 1'b0;
        state_d.loop_valid  = 1'b1;
        if (!state_q.loop_valid || (state_q.probe_age < state_q.loop_cycles)) begin
          state_d.loop_cycles = state_q.probe_age;
        end
      end else if (state_q.probe_age != '1) begin
        state_d.probe_age = state_q.probe_age + LOOP_W'(1);
      end
    end else if (write_valid_d) begin
      state_d.probe_valid = 1'b1;
      state_d.probe_seq   = state_q.next_seq;
      state_d.probe_age   = LOOP_W'(1);
    end

    // ACK cadence, shortened so that the peer's window never fills
    if (!state_q.loop_valid || (state_q.loop_cycles <= LOOP_W'(ACK_BUDGET - ACK_BATCH))) begin
      state_d.ack_batch = BATCH_W'(ACK_BATCH);
    end else if (state_q.loop_cycles >= LOOP_W'(ACK_BUDGET - 1)) begin
      state_d.ack_batch = BATCH_W'(1);
    end else begin
      state_d.ack_batch = BATCH_W'(LOOP_W'(ACK_BUDGET) - state_q.loop_cycles);
    end

    // Pending credits
    for (int v = 0; v < NUM_VCS; v++) begin
      state_d.pending[v] = state_q.pending[v]
          + HELD_W'(return_valid && !restart && (return_vc == VC_W'(v)))
          - HELD_W'(credit_attach && credit_grant[v]);
    end

    if (restart) begin
      state_d.slot_valid     = 1'b0;
      state_d.answer_pending = 1'b0;
      state_d.init_pending   = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Voted slot header, INIT snapshot, replay write and events
  // ---------------------------------------------------------------------------

  hmk_tmr_reg #(
      .WIDTH      ($bits(tx_held_t)),
      .RESET_VALUE('0)
  ) u_held (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (held_d),
      .q       (held_q),
      .mismatch(held_mismatch)
  );

  logic resume_error_d;

  assign resume_error_d = apply_valid && !apply_discard && !apply_in_window;

  always_comb begin
    held_d                = held_q;
    held_d.write_valid    = write_valid_d;
    held_d.write_seq      = state_q.next_seq;
    held_d.replay_event   = nak_accept;
    held_d.protocol_error = (link_up && peer_nak_valid && !nak_in_window)
        || (link_up && peer_ack_valid && !ack_in_window) || resume_error_d;
    held_d.resume_error   = resume_error_d;
    if (load_any) begin
      held_d.slot_token = (load_answer || load_init) ? token : '0;
      held_d.slot_echo  = load_answer ? echo_token : '0;
      held_d.slot_kept  = (load_answer || load_init)
          && (link_up ? held_q.snapshot_kept : rx_expected_kept);
    end
    if (!link_up) begin
      held_d.snapshot      = init_msg;
      held_d.snapshot_kept = rx_expected_kept;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  assign replay_event   = held_q.replay_event;
  assign protocol_error = held_q.protocol_error;
  assign resume_error   = held_q.resume_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vote_corrected <= 1'b0;
    end else begin
      vote_corrected <= state_mismatch || held_mismatch;
    end
  end

endmodule
