// =============================================================================
// hmk_link_rx.sv
// Link receiver checks, sequence state and control decode
// =============================================================================

module hmk_link_rx
  import hmk_pkg::*;
#(
    parameter int unsigned NAK_TIMEOUT = 160
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    rst_next_n,
    input  logic                    restart,
    input  logic                    restart_next,
    input  logic                    link_up,
    input  logic                    rx_valid,
    input  link_word_t              rx_word,
    input  logic       [       7:0] heartbeat_period,
    output logic                    flit_valid,
    output logic                    flit_unchecked,
    output logic       [  VC_W-1:0] flit_vc,
    output flit_t                   flit,
    output logic                    credit_valid,
    output logic       [  VC_W-1:0] credit_vc,
    output logic       [ SEQ_W-1:0] expected,
    output logic                    expected_kept,
    output logic                    seq_accepted,
    output logic                    peer_seen,
    output logic                    nak_request,
    output logic                    peer_ack_valid,
    output logic       [ SEQ_W-1:0] peer_ack,
    output logic                    peer_nak_valid,
    output logic       [ SEQ_W-1:0] peer_nak_seq,
    output logic                    peer_init_valid,
    output logic                    peer_init_is_ack,
    output logic       [  VC_W-1:0] peer_init_token,
    output logic       [  VC_W-1:0] peer_init_echo,
    output logic                    peer_init_kept,
    output init_msg_t               peer_init,
    output logic                    link_dead,
    output logic       [HINT_W-1:0] hint_rx,
    output logic                    crc_error,
    output logic                    protocol_error,
    output logic                    link_death,
    output logic                    vote_corrected
);

  localparam int unsigned NAK_TIMER_W = $clog2(NAK_TIMEOUT);
  localparam int unsigned WATCHDOG_W = 11;
  localparam logic [NAK_TIMER_W-1:0] NAK_LAST = NAK_TIMER_W'(NAK_TIMEOUT - 1);

  typedef struct packed {
    logic                   discard;
    logic                   dead;
    logic                   was_up;
    logic                   kept;
    logic [SEQ_W-1:0]       expected;
    logic [NAK_TIMER_W-1:0] nak_timer;
    logic [WATCHDOG_W-1:0]  watchdog;
  } rx_state_t;

  localparam int unsigned STATE_W = $bits(rx_state_t);

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  logic       word_valid_q;
  link_word_t word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= rx_valid && !restart && !restart_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_valid) begin
      word_q <= rx_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Voted state
  // ---------------------------------------------------------------------------

  rx_state_t state_q;
  rx_state_t state_d;
  logic      state_mismatch;

  hmk_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE('0)
  ) u_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (state_d),
      .q       (state_q),
      .mismatch(state_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  logic      [  CRC_W-1:0] crc_expected;
  logic      [  CRC_W-1:0] crc_zero;
  logic      [CRC16_W-1:0] crc16;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits are covered by CRC-16 and otherwise ignored
  ctrl_msg_t               ctrl_view;
  /* verilator lint_on UNUSEDSIGNAL */
  init_msg_t               init_view;

  assign ctrl_view = ctrl_msg_t'(word_q.payload);
  assign init_view = init_msg_t'(word_q.payload);

  hmk_crc8 u_crc_expected (
      .seq_context(state_q.expected),
      .body       (word_q[LINK_BODY_W-1:0]),
      .crc        (crc_expected)
  );

  hmk_crc8 u_crc_zero (
      .seq_context('0),
      .body       (word_q[LINK_BODY_W-1:0]),
      .crc        (crc_zero)
  );

  hmk_crc16 u_crc16 (
      .data(word_q.payload[CTRL_BODY_W-1:0]),
      .crc (crc16)
  );

  logic crc8_expected_ok;
  logic crc8_zero_ok;
  logic crc16_ok;
  logic is_data;
  logic is_control;
  logic link_ctype;
  logic init_ctype;

  assign crc8_expected_ok = (crc_expected == word_q.crc);
  assign crc8_zero_ok     = (crc_zero == word_q.crc);
  assign crc16_ok         = (crc16 == ctrl_view.crc16);
  assign is_control       = (word_q.kind == KIND_CONTROL);
  assign is_data          = !is_control && (word_q.kind != KIND_RESERVED);
  assign link_ctype       = ctrl_view.ctype inside {CTRL_ACK, CTRL_NAK, CTRL_REPLAY};
  assign init_ctype       = ctrl_view.ctype inside {CTRL_INIT, CTRL_INIT_ACK};

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------

  logic active;
  logic up_active;
  logic discard_active;
  logic good_init;
  logic data_accept;
  logic ctrl_accept;
  logic up_fail;
  logic discard_ctrl;
  logic replay_resume;
  logic good_control;
  logic alive;
  logic replay_seq_ok;

  assign active = word_valid_q;
  assign up_active = active && link_up && !state_q.discard;
  assign discard_active = active && link_up && state_q.discard;

  assign good_init = active && is_control && crc16_ok && crc8_zero_ok && init_ctype;

  // A REPLAY seen while up must name the expected word, or it is a failure
  assign replay_seq_ok = (ctrl_view.ctype != CTRL_REPLAY) || (ctrl_view.seq == state_q.expected);

  assign data_accept = up_active && is_data && crc8_expected_ok;
  assign ctrl_accept = up_active && is_control && crc8_expected_ok && crc16_ok && link_ctype
      && replay_seq_ok;
  assign up_fail = up_active && !data_accept && !ctrl_accept && !good_init;

  // While discarding the context is unknown, so CRC-16 alone admits a control word
  assign discard_ctrl = discard_active && is_control && crc16_ok && link_ctype;
  assign replay_resume = discard_ctrl && (ctrl_view.ctype == CTRL_REPLAY)
      && (ctrl_view.seq == state_q.expected) && crc8_expected_ok;

  assign good_control = ctrl_accept || discard_ctrl || good_init;

  // Any control word whose CRC-16 passes proves the peer is sending, even when
  // its context fails after lost data words. It still fails the check in UP.
  assign alive = active && link_up && is_control && crc16_ok && (link_ctype || init_ctype);

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  logic                  nak_expired;
  logic [WATCHDOG_W-1:0] watchdog_limit;
  logic                  watchdog_expired;
  logic                  death_now;

  assign nak_expired = state_q.discard && (state_q.nak_timer == NAK_LAST);

  // Death after four periods without a good control word. Control words
  // leave at most half a period apart, so a drop that loses D cycles of words
  // leaves at most D + P - 1 cycles without one, and a drop of three periods
  // ends one cycle inside the death time.
  assign watchdog_limit = {1'b0, heartbeat_period, 2'b00};
  assign watchdog_expired = (state_q.watchdog >= watchdog_limit);
  assign death_now        = !restart && link_up && !good_control && !alive && !watchdog_expired
      && (state_q.watchdog + WATCHDOG_W'(1) >= watchdog_limit);

  always_comb begin
    state_d = state_q;

    if (restart || !link_up) begin
      state_d.discard = 1'b0;
    end else if (up_fail) begin
      state_d.discard = 1'b1;
    end else if (replay_resume) begin
      state_d.discard = 1'b0;
    end

    // A port restart keeps the expected number, so that the peer can
    // resolve its replay window against it. Only a core reset loses it, and
    // it is known again once the link is up.
    if (data_accept && !restart) begin
      state_d.expected = state_q.expected + SEQ_W'(1);
    end
    if (link_up) begin
      state_d.kept = 1'b1;
    end

    if (up_fail || !state_q.discard || nak_expired) begin
      state_d.nak_timer = '0;
    end else begin
      state_d.nak_timer = state_q.nak_timer + NAK_TIMER_W'(1);
    end

    // Dead is held from the watchdog decision until the link is up again
    state_d.was_up = link_up;
    if (restart || (link_up && !state_q.was_up)) begin
      state_d.dead = 1'b0;
    end else if (death_now) begin
      state_d.dead = 1'b1;
    end

    if (restart || !link_up || good_control || alive) begin
      state_d.watchdog = '0;
    end else if (!watchdog_expired) begin
      state_d.watchdog = state_q.watchdog + WATCHDOG_W'(1);
    end
  end

  assign expected      = state_q.expected;
  assign expected_kept = state_q.kept;
  assign link_dead     = state_q.dead;

  // ---------------------------------------------------------------------------
  // Flit output
  // ---------------------------------------------------------------------------

  assign flit_valid    = data_accept && (word_q.kind != KIND_NULL);
  assign flit_unchecked = up_active && is_data && (word_q.kind != KIND_NULL);
  assign flit_vc       = word_q.vc;
  assign flit.data     = word_q.payload;
  assign flit.kind     = word_q.kind;

  // ---------------------------------------------------------------------------
  // Registered results
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              credit;
    logic [VC_W-1:0]   credit_vc;
    logic              seq_accepted;
    logic              peer_seen;
    logic              nak_request;
    logic              ack_valid;
    logic [SEQ_W-1:0]  ack;
    logic              nak_valid;
    logic [SEQ_W-1:0]  nak_seq;
    logic              init_valid;
    logic              init_is_ack;
    logic [VC_W-1:0]   init_token;
    logic [VC_W-1:0]   init_echo;
    logic              init_kept;
    init_msg_t         init;
    logic              crc_error;
    logic              protocol_error;
    logic              death;
    logic [HINT_W-1:0] hint;
  } rx_result_t;

  localparam int unsigned RESULT_W = $bits(rx_result_t);

  rx_result_t result_q;
  rx_result_t result_d;
  logic       result_mismatch;
  logic       protocol_fault;

  hmk_tmr_reg #(
      .WIDTH      (RESULT_W),
      .RESET_VALUE('0)
  ) u_result (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (1'b1),
      .d       (result_d),
      .q       (result_q),
      .mismatch(result_mismatch)
  );

  // Checks passed but the content is illegal
  assign protocol_fault = up_fail && crc8_expected_ok
      && ((word_q.kind == KIND_RESERVED) || (is_control && crc16_ok));

  always_comb begin
    result_d                = result_q;
    result_d.credit         = data_accept && word_q.credit_valid && !restart_next && rst_next_n;
    result_d.credit_vc      = word_q.credit_vc;
    result_d.seq_accepted   = data_accept;
    result_d.peer_seen      = data_accept || ctrl_accept || discard_ctrl;
    result_d.nak_request    = up_fail || (link_up && !restart && nak_expired && !replay_resume);
    result_d.ack_valid      = ctrl_accept || discard_ctrl;
    result_d.ack            = ctrl_view.ack;
    result_d.nak_valid      = (ctrl_accept || discard_ctrl) && (ctrl_view.ctype == CTRL_NAK);
    result_d.nak_seq        = ctrl_view.seq;
    result_d.init_valid     = good_init;
    result_d.init_is_ack    = (ctrl_view.ctype == CTRL_INIT_ACK);
    result_d.init_token     = word_q.vc;
    result_d.init_echo      = word_q.credit_vc;
    result_d.init_kept      = word_q.credit_valid;
    result_d.init           = init_view;
    result_d.crc_error      = up_fail && !protocol_fault;
    result_d.protocol_error = protocol_fault;
    result_d.death          = death_now;
    if (ctrl_accept || discard_ctrl) begin
      result_d.hint = ctrl_view.hint;
    end
  end

  assign credit_valid     = result_q.credit;
  assign credit_vc        = result_q.credit_vc;
  assign seq_accepted     = result_q.seq_accepted;
  assign peer_seen        = result_q.peer_seen;
  assign nak_request      = result_q.nak_request;
  assign peer_ack_valid   = result_q.ack_valid;
  assign peer_ack         = result_q.ack;
  assign peer_nak_valid   = result_q.nak_valid;
  assign peer_nak_seq     = result_q.nak_seq;
  assign peer_init_valid  = result_q.init_valid;
  assign peer_init_is_ack = result_q.init_is_ack;
  assign peer_init_token  = result_q.init_token;
  assign peer_init_echo   = result_q.init_echo;
  assign peer_init_kept   = result_q.init_kept;
  assign peer_init        = result_q.init;
  assign crc_error        = result_q.crc_error;
  assign protocol_error   = result_q.protocol_error;
  assign link_death       = result_q.death;
  assign hint_rx          = result_q.hint;

  // ---------------------------------------------------------------------------
  // Repairs
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vote_corrected <= 1'b0;
    end else begin
      vote_corrected <= state_mismatch || result_mismatch;
    end
  end

endmodule
