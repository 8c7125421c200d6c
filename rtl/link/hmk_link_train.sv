// =============================================================================
// hmk_link_train.sv
// Link bring-up, retrain and lost-state handling
// =============================================================================

module hmk_link_train
  import hmk_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     rst_next_n,
    input  logic                                     restart,
    input  logic                                     restart_next,
    input  logic      [             7:0]             heartbeat_period,
    input  logic                                     peer_init_valid,
    input  logic                                     peer_init_is_ack,
    input  logic      [        VC_W-1:0]             peer_init_token,
    input  logic      [        VC_W-1:0]             peer_init_echo,
    input  logic                                     peer_init_kept,
    /* verilator lint_off UNUSEDSIGNAL */
    // Type and CRC-16 were checked by the receiver
    input  init_msg_t                                peer_init,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     seq_accepted,
    input  logic                                     peer_seen,
    input  logic                                     link_death,
    input  logic                                     replay_lost,
    input  logic                                     resume_error,
    input  logic                                     walk_idle,
    input  logic                                     resolve_write,
    input  logic                                     resolve_write_known,
    input  logic      [       SEQ_W-1:0]             resolve_write_seq,
    input  logic      [WINDOW_GEN_W-1:0]             resolve_write_generation,
    input  logic      [       SEQ_W-1:0]             tx_next_seq,
    input  logic      [       SEQ_W-1:0]             tx_ack_seq,
    output logic                                     link_up,
    output logic                                     lost_state,
    output logic      [        VC_W-1:0]             token,
    output logic      [        VC_W-1:0]             echo_token,
    output logic                                     init_request,
    output logic                                     answer_request,
    output logic                                     apply_valid,
    output logic                                     apply_discard,
    output logic                                     apply_peer_lost,
    output logic      [       SEQ_W-1:0]             apply_seq,
    output logic                                     discard_mode,
    output logic                                     resolve_mode,
    output logic                                     resolve_known,
    output logic      [       SEQ_W-1:0]             resolve_seq,
    output logic                                     rebase_valid,
    output logic      [       SEQ_W-1:0]             rebase_seq,
    output logic                                     mirror_load,
    output logic      [     NUM_VCS-1:0][HELD_W-1:0] mirror_count,
    output logic                                     retrain,
    output logic      [WINDOW_GEN_W-1:0]             window_generation,
    output logic                                     vote_corrected
);

  // Contents of the peer's INIT, compared to spot a repeated one
  typedef struct packed {
    logic [VC_W-1:0]                token;
    logic [SEQ_W-1:0]               expected;
    logic                           kept;
    logic                           lost_state;
    logic [NUM_VCS-1:0][HELD_W-1:0] held;
  } peer_info_t;

  typedef struct packed {
    logic                    port_up;
    logic                    load_ready;
    logic                    up;
    logic                    lost;
    logic                    restarting;
    logic [VC_W-1:0]         token;
    logic                    have_peer;
    logic                    have_ack;
    logic                    peer_accepted;
    logic                    apply_pending;
    logic                    discard_pending;
    logic                    death_discard;
    logic                    resolve_known;
    logic [SEQ_W-1:0]        resolve_seq;
    logic                    retrain;
    logic [7:0]              init_timer;
    logic [WINDOW_GEN_W-1:0] generation;
    peer_info_t              info;
  } train_state_t;

  localparam int unsigned STATE_W = $bits(train_state_t);

  // Out of reset the link has lost its state
  localparam train_state_t RESET_STATE = '{
      port_up: 1'b0,
      load_ready: 1'b0,
      up: 1'b0,
      lost: 1'b1,
      restarting: 1'b0,
      token: '0,
      have_peer: 1'b0,
      have_ack: 1'b0,
      peer_accepted: 1'b0,
      apply_pending: 1'b0,
      discard_pending: 1'b0,
      death_discard: 1'b0,
      resolve_known: 1'b0,
      resolve_seq: '0,
      retrain: 1'b0,
      init_timer: 8'd0,
      generation: '0,
      info: '0
  };

  train_state_t state_q;
  train_state_t state_d;
  logic         state_mismatch;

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

  // ---------------------------------------------------------------------------
  // Peer INIT
  // ---------------------------------------------------------------------------

  peer_info_t received;
  logic       acknowledges;
  logic       repeated;
  logic       fault_lost;
  logic       retrain_now;
  logic       take_info;
  logic       apply_now;
  logic       discard_now;
  logic       go_up;
  logic       death_now;
  logic       death_walk_done;
  logic       expected_in_window;
  logic       written_in_window;
  logic       write_now;
  logic       init_due;

  assign received.token = peer_init_token;
  assign received.expected = peer_init.expected;
  assign received.kept = peer_init_kept;
  assign received.lost_state = peer_init.lost_state;
  assign received.held = peer_init.held;

  // An INIT_ACK that answers an older INIT of this side counts as an INIT
  assign acknowledges = peer_init_is_ack && (peer_init_echo == state_q.token);

  assign repeated = (received == state_q.info);
  assign fault_lost = replay_lost || resume_error;

  // A death walks the replay buffer at once to count its packets as
  // unknown. The words are kept for the resolution walk but never replayed,
  // because the side retrains with lost state. Old words sent after recovery
  // could reach the neighbor behind newer VC0 words moved to another link of
  // the group meanwhile.
  assign death_now = link_death && !restart;
  assign death_walk_done = state_q.discard_pending && state_q.death_discard && walk_idle;

  // While up, an INIT or a new INIT_ACK retrains at once, and a repeat of the
  // INIT_ACK the link came up on is a retry. The peer sends INIT only before
  // it holds this side's INIT, so an INIT while up means the peer trains
  // again. An INIT equal to the one the link came up on must still retrain,
  // because a peer core reset before its first word here sends exactly that.
  assign retrain_now = state_q.up && (fault_lost || link_death || (peer_init_valid && (!repeated
      || !peer_init_is_ack)));

  assign take_info = peer_init_valid && !restart && (!state_q.up || retrain_now);

  // The INIT is applied a cycle after it is taken, from registered state only,
  // so the mirror is never reloaded in a cycle in which the link still sends
  // and the INIT compare stays out of the rewind path. An INIT taken in the
  // same cycle is applied again in the next one. An INIT that arrives while a
  // walk runs waits for its end, because the words from the peer's expected
  // number on would overwrite slots the walk has not read yet.
  assign apply_now = state_q.apply_pending && !state_q.up && !restart && !state_q.discard_pending;
  assign discard_now = state_q.info.lost_state || state_q.lost || fault_lost;
  assign expected_in_window = SEQ_W'(state_q.info.expected - tx_ack_seq)
      <= SEQ_W'(tx_next_seq - tx_ack_seq);

  // Management applies the peer's expected number to the window of a link
  // that stays down. A write that meets a walk or a pending peer INIT is
  // dropped, because the bring-up resolves the window then. After the write
  // the bring-up finds the window empty. A write must quote the current
  // window generation, so that a number read before the link was up again
  // and died again is never applied to the newer window.
  assign written_in_window = SEQ_W'(resolve_write_seq - tx_ack_seq)
      <= SEQ_W'(tx_next_seq - tx_ack_seq);
  assign write_now = resolve_write && !restart && !state_q.up && state_q.lost
      && !state_q.discard_pending && !state_q.apply_pending && !take_info && !fault_lost
      && !death_now && (resolve_write_generation == state_q.generation);

  assign go_up = !state_q.up && !restart && state_q.have_peer && state_q.have_ack
      && !state_q.apply_pending && !state_q.discard_pending && !take_info && !fault_lost
      && !death_now;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    state_d = state_q;

    if (restart) begin
      // The token moves once per restart, however long it is held
      state_d                 = RESET_STATE;
      state_d.restarting      = 1'b1;
      state_d.token           = state_q.token + VC_W'(!state_q.restarting);

      // A walk runs on through a restart. Starting it again later would
      // count its packets twice.
      state_d.discard_pending = state_q.discard_pending && !death_walk_done;
      state_d.death_discard   = state_q.death_discard && !death_walk_done;
      state_d.resolve_known   = state_q.resolve_known;
      state_d.resolve_seq     = state_q.resolve_seq;
    end else begin
      state_d.restarting = 1'b0;
      state_d.retrain    = retrain_now;

      if (fault_lost || death_now) begin
        state_d.lost      = 1'b1;
        state_d.have_peer = 1'b0;
        state_d.have_ack  = 1'b0;
      end

      if (retrain_now || ((fault_lost || death_now) && !state_q.up)) begin
        state_d.up        = 1'b0;
        state_d.token     = state_q.token + VC_W'(1);
        state_d.have_peer = 1'b0;
        state_d.have_ack  = 1'b0;
      end

      // Once a peer INIT is applied, the resolution walk ends at the peer's
      // expected number. That number resolves the window only when the peer
      // kept it and it lies inside the window.
      if (apply_now && discard_now) begin
        state_d.discard_pending = 1'b1;
        state_d.resolve_known   = state_q.info.kept && expected_in_window;
        state_d.resolve_seq     = state_q.info.expected;
      end
      if (apply_now) begin
        state_d.apply_pending = 1'b0;
      end

      if (write_now) begin
        state_d.discard_pending = 1'b1;
        state_d.resolve_known   = resolve_write_known && written_in_window;
        state_d.resolve_seq     = resolve_write_seq;
      end

      if (take_info) begin
        state_d.info          = received;
        state_d.have_peer     = 1'b1;
        state_d.apply_pending = 1'b1;
        if (acknowledges && !retrain_now && !fault_lost) begin
          state_d.have_ack = 1'b1;
        end
      end

      if (rebase_valid || death_walk_done) begin
        state_d.discard_pending = 1'b0;
        state_d.death_discard   = 1'b0;
      end

      if (death_now) begin
        state_d.discard_pending = 1'b1;
        state_d.death_discard   = 1'b1;
      end

      if (go_up) begin
        state_d.up            = 1'b1;
        state_d.peer_accepted = 1'b0;
      end

      if (state_q.up && seq_accepted) begin
        state_d.peer_accepted = 1'b1;
      end
      // Lost state is reported until the peer is seen up, because a drop
      // before that would otherwise let the peer resume with stale credits.
      if (state_q.up && peer_seen && !fault_lost && !death_now) begin
        state_d.lost = 1'b0;
      end

      // INIT and INIT_ACK repeat every H from the last one requested, like
      // the heartbeat, so a three-period drop against a training peer ends
      // inside the death time of the side that is up. While answering, the
      // INIT_ACK is requested a cycle sooner, so that it is loaded in the
      // cycle the heartbeat falls due and takes its place. A full H would
      // let a heartbeat ACK go out one cycle ahead of every INIT_ACK.
      if ((state_q.up && state_q.peer_accepted) || init_request || answer_request) begin
        state_d.init_timer = (heartbeat_period >> 1)
            - ((state_d.up && !state_d.peer_accepted) ? 8'd2 : 8'd1);
      end else begin
        state_d.init_timer = state_q.init_timer - 8'd1;
      end
    end

    // Window generation, kept through a restart
    state_d.generation = state_q.generation
        + WINDOW_GEN_W'((state_q.up && !state_d.up) || death_now);

    // Outputs to other units
    state_d.port_up = state_d.up && !restart_next && rst_next_n;
    state_d.load_ready = state_d.apply_pending && !state_d.up && !state_d.discard_pending
        && !restart_next && rst_next_n;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // The up flag and the mirror load are cleared a cycle ahead from the next
  // restart and reset, so that no transfer is taken in their first cycle
  // and neither gates the outputs.
  assign link_up = state_q.port_up;
  assign lost_state = state_q.lost;
  assign token = state_q.token;
  assign echo_token = state_q.info.token;
  assign discard_mode = state_q.discard_pending;
  assign resolve_mode = !state_q.death_discard;
  assign resolve_known = state_q.resolve_known;
  assign resolve_seq = state_q.resolve_seq;

  // Once the peer's INIT is known, the periodic word is an INIT_ACK. It is
  // repeated after going up until the peer's first data word arrives, because
  // the INIT_ACK sent on going up can be lost and the peer then only sends
  // INIT_ACKs itself.
  assign init_due = !restart && !(state_q.up && state_q.peer_accepted)
      && (state_q.init_timer == '0);
  assign init_request = init_due && !state_q.up && !state_q.have_peer;
  assign answer_request = (peer_init_valid && !acknowledges && !restart) || go_up
      || (init_due && (state_q.up || state_q.have_peer));

  assign apply_valid = apply_now;
  assign apply_discard = discard_now;
  assign apply_peer_lost = state_q.info.lost_state;
  assign apply_seq = state_q.info.expected;

  // A death walk leaves the buffer as it is. The resolution walk that
  // follows the peer INIT empties it and moves it to the peer's expected.
  assign rebase_valid = state_q.discard_pending && !state_q.death_discard && walk_idle && !restart;
  assign rebase_seq = state_q.resolve_seq;

  assign mirror_load = state_q.load_ready && discard_now;
  assign mirror_count = state_q.info.held;

  assign retrain = state_q.retrain;
  assign window_generation = state_q.generation;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vote_corrected <= 1'b0;
    end else begin
      vote_corrected <= state_mismatch;
    end
  end

endmodule
