// =============================================================================
// hmk_top_fault_tests.svh
// Link death, upset, link error and retrain tests
// =============================================================================

  localparam int unsigned SIDES = 2;
  localparam int unsigned SIDE_ROUTER = 0;
  localparam int unsigned SIDE_ENDPOINT = 1;
  localparam int unsigned SEQ_SPACE = 256;
  localparam int unsigned DEATH_CYCLES = 4 * int'(DEFAULT_HEARTBEAT_PERIOD);
  localparam int unsigned MASK_CYCLES = 16;
  localparam int unsigned RETRY_CUT_CYCLES = 3 * int'(DEFAULT_HEARTBEAT_PERIOD);
  localparam int unsigned TIMEOUT_CYCLES = 2048;
  localparam int unsigned TIMEOUT_RESOLUTION = 62;
  localparam int unsigned APB_POLL_CYCLES = 2 * (APB_WAIT_STATES + 2);

  // A replay walk reads one word per cycle, a full window and a few cycles
  // of pipeline
  localparam int unsigned WALK_CYCLES = 128 + 8;
  localparam int unsigned UPSET_PORT = 1;
  localparam int unsigned UPSET_TARGET = 2;
  localparam int unsigned GROUP_FIRST = 5;
  localparam int unsigned GROUP_SECOND = 6;
  localparam int unsigned GROUP_ROW = 100;
  localparam int unsigned OTHER_ROW = 101;

  // Replay round trip of the link, from its own testbench, at serializer
  // latency 4 in each direction (link_replay_rtt), less the two latencies
  localparam int unsigned RTT_AT_LATENCY_4 = 19;
  localparam int unsigned RTT_FIXED = RTT_AT_LATENCY_4 - 8;

  localparam logic [15:0] TABLE_LOOKUP_CORRECTED = 16'h0280;
  localparam logic [15:0] TABLE_SCRUB_CORRECTED = 16'h0284;
  localparam logic [15:0] TABLE_SCRUB_UNCORRECTABLE = 16'h0288;
  localparam int unsigned IRQ_BIT_FLUSH = 2;
  localparam int unsigned IRQ_BIT_UNCORRECTABLE = 3;
  localparam int unsigned IRQ_BIT_TRUNCATION = 4;

  // ---------------------------------------------------------------------------
  // Link word tracker
  // ---------------------------------------------------------------------------

  // Side 0 is the router port, side 1 the endpoint link on the same port
  int unsigned     track_next_seq    [SIDES] [NUM_PORTS];
  int unsigned     track_acked       [SIDES] [NUM_PORTS];
  int unsigned     track_word_id     [SIDES] [NUM_PORTS] [SEQ_SPACE];
  bit              track_word_head   [SIDES] [NUM_PORTS] [SEQ_SPACE];
  bit              track_word_error  [SIDES] [NUM_PORTS] [SEQ_SPACE];
  int unsigned     track_send_open   [SIDES] [NUM_PORTS] [NUM_VCS];
  int unsigned     track_receive_open[SIDES] [NUM_PORTS] [NUM_VCS];
  int unsigned     track_peer_expected[SIDES][NUM_PORTS];
  bit              track_training    [SIDES] [NUM_PORTS];
  link_word_t      track_init_sent   [SIDES] [NUM_PORTS];
  bit              track_armed       [SIDES] [NUM_PORTS];
  longint unsigned track_death_cycle [SIDES] [NUM_PORTS];
  longint unsigned track_last_word   [int unsigned];
  int unsigned     death_send_open   [SIDES] [NUM_PORTS] [NUM_VCS];
  int unsigned     death_acked       [SIDES] [NUM_PORTS];
  int unsigned     death_next        [SIDES] [NUM_PORTS];
  bit              count_pending     [SIDES] [NUM_PORTS];
  int unsigned     count_set         [SIDES] [NUM_PORTS] [$];
  int unsigned     replay_set        [SIDES] [NUM_PORTS] [$];
  int unsigned     open_set          [SIDES] [NUM_PORTS] [$];
  logic            endpoint_in_restart[NUM_PORTS];

  initial begin
    for (int s = 0; s < SIDES; s++)
      for (int p = 0; p < NUM_PORTS; p++) begin
        track_next_seq[s][p] = 0;
        track_acked[s][p] = 0;
        track_peer_expected[s][p] = 0;
        track_training[s][p] = 1;
        track_init_sent[s][p] = '0;
        track_armed[s][p] = 0;
        track_death_cycle[s][p] = NO_CYCLE;
        for (int v = 0; v < NUM_VCS; v++) begin
          track_send_open[s][p][v] = 0;
          track_receive_open[s][p][v] = 0;
        end
      end
  end

  function automatic bit holds(input int unsigned set[$], input int unsigned id);
    foreach (set[i]) if (set[i] == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned word_packet(input link_word_t word, input int unsigned open_id);
    case (word.kind)
      KIND_HEAD, KIND_SINGLE: return word.payload[31] ? 32'(word.payload[31:0]) : 0;
      KIND_BODY, KIND_TAIL:   return word.payload[63] ? 32'(word.payload[63:32]) : 0;
      KIND_ERROR:             return open_id;
      default:                return 0;
    endcase
  endfunction

  // A packet that ends with an error end mark between from and to was
  // counted where it was cut, and the walks leave it out
  function automatic bit cut_between(input int unsigned side, input int unsigned port,
                                     input int unsigned from, input int unsigned to,
                                     input int unsigned id);
    for (int unsigned seq = from; seq != to; seq = (seq + 1) % SEQ_SPACE)
      if (track_word_error[side][port][seq] && track_word_id[side][port][seq] == id) return 1'b1;
    return 1'b0;
  endfunction

  // Packets whose head or single word is in the replay window, and packets
  // open at the receiver
  function automatic void track_snapshot(input int unsigned side, input int unsigned port);
    int unsigned seq;
    int unsigned id;
    replay_set[side][port].delete();
    open_set[side][port].delete();
    seq = track_acked[side][port];
    while (seq != track_next_seq[side][port]) begin
      id = track_word_id[side][port][seq];
      if (id != 0 && track_word_head[side][port][seq] &&
          !cut_between(side, port, seq, track_next_seq[side][port], id))
        replay_set[side][port].push_back(id);
      seq = (seq + 1) % SEQ_SPACE;
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      death_send_open[side][port][v] = track_send_open[side][port][v];
      if (track_receive_open[side][port][v] != 0)
        open_set[side][port].push_back(track_receive_open[side][port][v]);
    end
    death_acked[side][port] = track_acked[side][port];
    death_next[side][port] = track_next_seq[side][port];
    count_pending[side][port] = 1;
    track_armed[side][port] = 0;
    track_death_cycle[side][port] = cycle;
    note($sformatf(
         "%s %0d entered training: %0d packets in its replay window, %0d open at its receiver",
         side == SIDE_ROUTER ? "router port" : "endpoint",
         port,
         replay_set[side][port].size(),
         open_set[side][port].size()
         ));
  endfunction

  // Packets whose head or single word lies at or after the expected number
  // in the peer INIT are counted as truncated. A packet whose head lies
  // before it is open or whole at the peer. An expected number outside the
  // window resolves nothing.
  function automatic void count_from_expected(input int unsigned side, input int unsigned port);
    int unsigned seq;
    int unsigned id;
    int unsigned span;
    int unsigned offset;
    count_set[side][port].delete();
    span = (death_next[side][port] - death_acked[side][port] + SEQ_SPACE) % SEQ_SPACE;
    offset = (track_peer_expected[side][port] - death_acked[side][port] + SEQ_SPACE) % SEQ_SPACE;
    seq = offset <= span ? track_peer_expected[side][port] : death_next[side][port];
    while (seq != death_next[side][port]) begin
      id = track_word_id[side][port][seq];
      if (id != 0 && track_word_head[side][port][seq] &&
          !cut_between(side, port, seq, death_next[side][port], id))
        count_set[side][port].push_back(id);
      seq = (seq + 1) % SEQ_SPACE;
    end
  endfunction

  // Same training attempt and the same contents: token, kept, expected,
  // lost_state and held
  function automatic bit same_init(input link_word_t first, input link_word_t second);
    init_msg_t first_init;
    init_msg_t second_init;
    first_init = first.payload;
    second_init = second.payload;
    return first.vc == second.vc && first.credit_valid == second.credit_valid &&
        first_init.expected == second_init.expected &&
        first_init.lost_state == second_init.lost_state && first_init.held == second_init.held;
  endfunction

  function automatic void track_send(input int unsigned side, input int unsigned port,
                                     input link_word_t word);
    ctrl_msg_t   message;
    int unsigned id;
    int unsigned seq;

    if (word.kind == KIND_CONTROL) begin
      message = word.payload;
      if (message.ctype == CTRL_REPLAY) track_next_seq[side][port] = message.seq;

      // A side that is up repeats its INIT_ACK while it answers, and its
      // numbering runs on. Only an INIT, or an INIT_ACK with other contents,
      // starts a new attempt.
      if (message.ctype == CTRL_INIT || message.ctype == CTRL_INIT_ACK) begin
        if (message.ctype == CTRL_INIT || track_training[side][port] ||
            !same_init(word, track_init_sent[side][port])) begin
          if (track_armed[side][port]) track_snapshot(side, port);
          track_training[side][port] = 1;
        end
        track_init_sent[side][port] = word;
      end
      return;
    end
    if (word.kind == KIND_RESERVED) return;

    // Transmit resumes at the number the peer expects
    if (track_training[side][port] && count_pending[side][port]) begin
      count_from_expected(side, port);
      count_pending[side][port] = 0;
    end
    if (track_training[side][port]) begin
      track_training[side][port] = 0;
      track_next_seq[side][port] = track_peer_expected[side][port];
      track_acked[side][port] = track_peer_expected[side][port];
    end

    seq = track_next_seq[side][port];
    id  = word_packet(word, track_send_open[side][port][word.vc]);
    track_word_id[side][port][seq] = id;
    track_word_head[side][port][seq] = word.kind inside {KIND_HEAD, KIND_SINGLE};
    track_word_error[side][port][seq] = word.kind == KIND_ERROR;
    track_next_seq[side][port] = (seq + 1) % SEQ_SPACE;
    if (side == SIDE_ROUTER && id != 0) track_last_word[id] = cycle;
    case (word.kind)
      KIND_HEAD: track_send_open[side][port][word.vc] = id;
      KIND_TAIL, KIND_SINGLE, KIND_ERROR: track_send_open[side][port][word.vc] = 0;
      default: ;
    endcase
  endfunction

  function automatic void track_receive(input int unsigned side, input int unsigned port,
                                        input link_word_t word);
    ctrl_msg_t   message;
    init_msg_t   init;
    int unsigned id;

    if (word.kind == KIND_CONTROL) begin
      message = word.payload;
      init = word.payload;
      // A side in restart or training ignores the ack fields it receives
      if ((message.ctype == CTRL_ACK || message.ctype == CTRL_NAK || message.ctype == CTRL_REPLAY) &&
          !track_training[side][port] && !(side == SIDE_ENDPOINT && endpoint_in_restart[port]))
        track_acked[side][port] = message.ack;
      if (message.ctype == CTRL_INIT || message.ctype == CTRL_INIT_ACK)
        track_peer_expected[side][port] = init.expected;
      return;
    end

    // An endpoint in restart ignores every word it receives, so a tail that
    // arrives then leaves its packet open there
    if (side == SIDE_ENDPOINT && endpoint_in_restart[port]) return;
    id = word_packet(word, track_receive_open[side][port][word.vc]);
    case (word.kind)
      KIND_HEAD: track_receive_open[side][port][word.vc] = id;
      KIND_TAIL, KIND_SINGLE, KIND_ERROR: track_receive_open[side][port][word.vc] = 0;
      default: ;
    endcase
  endfunction

  logic       endpoint_sent_valid    [NUM_PORTS];
  link_word_t endpoint_sent_word     [NUM_PORTS];
  logic       endpoint_received_valid[NUM_PORTS];
  link_word_t endpoint_received_word [NUM_PORTS];
  logic       endpoint_taken_valid   [NUM_PORTS];
  link_word_t endpoint_taken_word    [NUM_PORTS];

  initial foreach (endpoint_taken_valid[p]) endpoint_taken_valid[p] = 1'b0;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : gen_track
    assign endpoint_sent_valid[p] = gen_link[p].endpoint_tx_valid;
    assign endpoint_sent_word[p] = gen_link[p].endpoint_tx_word;
    assign endpoint_received_valid[p] = gen_link[p].endpoint_rx_valid;
    assign endpoint_received_word[p] = gen_link[p].endpoint_rx_word;
    assign endpoint_in_restart[p] = gen_link[p].endpoint.ctrl.restart;
  end

  always @(posedge clk) begin
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (link_tx_valid[p]) track_send(SIDE_ROUTER, p, link_word_t'(link_tx_word[p]));
      if (endpoint_sent_valid[p]) track_send(SIDE_ENDPOINT, p, endpoint_sent_word[p]);
      if (link_rx_valid[p]) track_receive(SIDE_ROUTER, p, link_word_t'(link_rx_word[p]));
      // The endpoint checks a pin word one cycle after it arrives, and a
      // restart in either cycle drops it, so the tracker takes it then
      if (endpoint_taken_valid[p]) track_receive(SIDE_ENDPOINT, p, endpoint_taken_word[p]);
      endpoint_taken_valid[p] <= endpoint_received_valid[p] && !endpoint_in_restart[p];
      endpoint_taken_word[p]  <= endpoint_received_word[p];
      if (link_rx_valid[p]) begin
        if (rx_model_on) rx_model(p, link_word_t'(link_rx_word[p]));
        else rx_note_init(p, link_word_t'(link_rx_word[p]));
      end
    end
  end

  function automatic void arm_tracker(input int unsigned port);
    for (int s = 0; s < SIDES; s++) begin
      track_armed[s][port] = 1;
      track_death_cycle[s][port] = NO_CYCLE;
      replay_set[s][port].delete();
      open_set[s][port].delete();
      count_set[s][port].delete();
      count_pending[s][port] = 0;
      for (int v = 0; v < NUM_VCS; v++) death_send_open[s][port][v] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Receive check model of the router side
  // ---------------------------------------------------------------------------

  function automatic logic [15:0] crc16(input logic [47:0] body);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 47; i >= 0; i--) crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ body[i]) ? 16'h1021 : 16'h0);
    return crc;
  endfunction

  typedef enum int {
    RX_TRAINING,
    RX_UP,
    RX_DISCARD
  } rx_state_e;

  rx_state_e       rx_state         [NUM_PORTS];
  int unsigned     rx_expected      [NUM_PORTS];
  int unsigned     rx_failures      [NUM_PORTS];
  int unsigned     rx_credit_failures[NUM_PORTS];
  int unsigned     rx_discard_bad   [NUM_PORTS];
  longint unsigned rx_failure_cycle [NUM_PORTS];
  int unsigned     rx_round_trip_max[NUM_PORTS];
  link_word_t      rx_init_word     [NUM_PORTS];
  int unsigned     rx_init_repeats  [NUM_PORTS];
  bit              rx_model_on;
  int unsigned     context_of_crc   [SEQ_SPACE];

  // The CRC is linear with a zero start, so the context of a good word
  // follows from its CRC and the CRC of its body alone
  initial begin
    for (int c = 0; c < SEQ_SPACE; c++) context_of_crc[crc8(8'(c), '0)] = c;
    rx_model_on = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_state[p] = RX_TRAINING;
      rx_expected[p] = 0;
      rx_failures[p] = 0;
      rx_credit_failures[p] = 0;
      rx_discard_bad[p] = 0;
      rx_round_trip_max[p] = 0;
      rx_init_word[p] = '0;
      rx_init_repeats[p] = 0;
    end
  end

  function automatic bit rx_init_good(input link_word_t word);
    ctrl_msg_t message;
    message = word.payload;
    return word.kind == KIND_CONTROL && message.crc16 == crc16(word.payload[47:0]) &&
        (message.ctype == CTRL_INIT || message.ctype == CTRL_INIT_ACK) &&
        word.crc == crc8(8'h00, word[LINK_BODY_W-1:0]);
  endfunction

  // Last good INIT or INIT_ACK before the model starts
  function automatic void rx_note_init(input int unsigned port, input link_word_t word);
    if (rx_init_good(word)) rx_init_word[port] = word;
  endfunction

  function automatic void rx_model(input int unsigned port, input link_word_t word);
    ctrl_msg_t message;
    bit        crc8_good;
    bit        crc16_good;
    bit        init_good;

    message = word.payload;
    crc8_good = word.crc == crc8(8'(rx_expected[port]), word[LINK_BODY_W-1:0]);
    crc16_good = word.kind == KIND_CONTROL && message.crc16 == crc16(word.payload[47:0]);
    init_good = rx_init_good(word);

    // Bring-up is not modelled: the model restarts at the first data word.
    // A side that has gone up repeats its INIT_ACK until it accepts a data
    // word, and the router ignores the repeat, so the model must too. Taking
    // it as a new bring-up while the router discards would resynchronize the
    // model on a word that the router drops.
    if (init_good) begin
      if (message.ctype == CTRL_INIT_ACK && rx_state[port] != RX_TRAINING &&
          word == rx_init_word[port]) begin
        rx_init_repeats[port]++;
        return;
      end
      rx_init_word[port] = word;
      rx_state[port] = RX_TRAINING;
      return;
    end
    case (rx_state[port])
      RX_TRAINING: begin
        if (word.kind <= KIND_ERROR) begin
          rx_expected[port] =
              (context_of_crc[word.crc ^ crc8(8'h00, word[LINK_BODY_W-1:0])] + 1) % SEQ_SPACE;
          rx_state[port] = RX_UP;
        end
      end
      RX_UP: begin
        if (word.kind <= KIND_ERROR && crc8_good) begin
          rx_expected[port] = (rx_expected[port] + 1) % SEQ_SPACE;
        end else if (word.kind == KIND_CONTROL && crc8_good && crc16_good &&
                     message.ctype <= CTRL_REPLAY &&
                     !(message.ctype == CTRL_REPLAY && message.seq != rx_expected[port])) begin
        end else begin
          rx_failures[port]++;
          if (serdes_out_credit_hit[0][port]) rx_credit_failures[port]++;
          rx_failure_cycle[port] = cycle;
          rx_state[port] = RX_DISCARD;
        end
      end
      RX_DISCARD: begin
        if (word.kind == KIND_CONTROL && !crc16_good) rx_discard_bad[port]++;
        if (word.kind == KIND_CONTROL && crc16_good && crc8_good && message.ctype == CTRL_REPLAY &&
            message.seq == rx_expected[port]) begin
          rx_state[port] = RX_UP;
          if (cycle - rx_failure_cycle[port] > rx_round_trip_max[port])
            rx_round_trip_max[port] = int'(cycle - rx_failure_cycle[port]);
        end
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Shared checks
  // ---------------------------------------------------------------------------

  task automatic read_sum(input logic [15:0] offset, input int except_port,
                          output int unsigned total);
    logic [31:0] value;
    total = 0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (p == except_port) continue;
      apb.read(port_reg(p, offset), value);
      total += value;
    end
  endtask

  // Counters that must stay at zero, apart from the ones named
  task automatic expect_quiet(input string label, input logic [15:0] allowed[$]);
    logic [31:0] value;
    for (int p = 1; p < NUM_PORTS; p++)
    foreach (LOSS_COUNTERS[k]) begin
      bit skip;
      skip = 0;
      foreach (allowed[a]) if (allowed[a] == LOSS_COUNTERS[k]) skip = 1;
      if (skip) continue;
      apb.read_expect(port_reg(p, LOSS_COUNTERS[k]), 0, $sformatf(
                      "%s port %0d counter %02h", label, p, LOSS_COUNTERS[k]));
    end
  endtask

  // Cut to mask, read over APB
  task automatic wait_masked(input int unsigned port, input longint unsigned cut,
                             input string label, output longint unsigned masked);
    logic [31:0] status;
    masked = NO_CYCLE;
    do begin
      apb.read(port_reg(port, PORT_STATUS), status);
      if (status[PORT_STATUS_MASKED]) masked = apb.last_setup_cycle;
    end while (masked == NO_CYCLE && cycle < cut + 4 * DEATH_CYCLES);
    if (masked == NO_CYCLE) begin
      fail($sformatf("%s: port %0d not masked %0d cycles after the cut", label, port,
                     4 * DEATH_CYCLES));
      return;
    end
    $display("FIGURE %s_cut_to_mask_cycles %0d", label, masked - cut);
    if (masked - cut < DEATH_CYCLES - DEFAULT_HEARTBEAT_PERIOD ||
        masked - cut > DEATH_CYCLES + MASK_CYCLES + APB_POLL_CYCLES)
      fail($sformatf(
           "%s: masked %0d cycles after the cut, expected %0d to %0d",
           label,
           masked - cut,
           DEATH_CYCLES - DEFAULT_HEARTBEAT_PERIOD,
           DEATH_CYCLES + MASK_CYCLES
           ));
    if (!status[PORT_STATUS_DEAD] || status[PORT_STATUS_LIVE])
      fail($sformatf("%s: status %08h after the mask", label, status));

    // Live bit against the last control word at the receive pin
    if (live_fall_cycle[port] == NO_CYCLE || live_fall_cycle[port] < cut) begin
      fail($sformatf("%s: no fall of the live bit of port %0d after the cut", label, port));
      return;
    end
    $display("FIGURE %s_control_to_mask_cycles %0d", label,
             live_fall_cycle[port] - rx_control_cycle[port]);
    if (live_fall_cycle[port] - rx_control_cycle[port] <= DEATH_CYCLES ||
        live_fall_cycle[port] - rx_control_cycle[port] > DEATH_CYCLES + MASK_CYCLES)
      fail($sformatf("%s: live bit fell %0d cycles after the last control word, expected %0d to %0d",
                     label, live_fall_cycle[port] - rx_control_cycle[port], DEATH_CYCLES + 1,
                     DEATH_CYCLES + MASK_CYCLES));
  endtask

  // The router side goes up only after its resolution walk, one word of its
  // replay window per cycle, so it can follow the endpoint by a window
  task automatic restore_link(input int unsigned port, input string label);
    logic [31:0]     status;
    longint unsigned endpoint_up_cycle;
    serdes_cut[0][port] = 0;
    serdes_cut[1][port] = 0;
    wait_links_up(label);
    endpoint_up_cycle = cycle;
    do apb.read(port_reg(port, PORT_STATUS), status);
    while (!status[PORT_STATUS_LINK_UP] && cycle < endpoint_up_cycle + 50 + WALK_CYCLES);
    if (!status[PORT_STATUS_LINK_UP] || !status[PORT_STATUS_MASKED] || status[PORT_STATUS_LIVE])
      fail($sformatf("%s: status %08h after the link came back, expected up and masked", label,
                     status));
    masked_port = -1;
    apb.write(port_reg(port, PORT_CTRL), PORT_CTRL_REENABLE);
    wait_port_live(port, label);
    model.link_up[port] = 1;
    recovered_cycle = cycle;
    risk_port = -2;
  endtask

  // Packets in the replay window at the death stay unknown until the retrain
  task automatic check_unknown(input string label, input int unsigned port);
    logic [31:0] unknown;
    while (cycle < track_death_cycle[SIDE_ROUTER][port] + WALK_CYCLES) @(posedge clk);
    apb.read(port_reg(port, LINK_REPLAY_UNKNOWN), unknown);
    $display("SUMMARY %s: LINK_REPLAY_UNKNOWN[%0d] %0d while dead (expected number %0d), %0d packets in the replay window",
             label, port, unknown[7:0], unknown[15:8], replay_set[SIDE_ROUTER][port].size());
    if (unknown[7:0] != replay_set[SIDE_ROUTER][port].size())
      fail($sformatf("%s: LINK_REPLAY_UNKNOWN[%0d] %0d while dead, expected %0d", label, port,
                     unknown[7:0], replay_set[SIDE_ROUTER][port].size()));
  endtask

  // Every packet is delivered once, or lost or cut and counted on the side
  // where the spec places it. A side whose peer kept its expected number
  // counts as truncated the packets whose head lies at or after the expected
  // number of the peer INIT. A side whose peer lost it (core reset) counts
  // every packet with its head in the window as unresolved.
  task automatic death_ledger(input string label, input int unsigned port,
                              input bit router_peer_kept, input bit endpoint_peer_kept);
    logic [31:0] replay_counted;
    logic [31:0] unresolved;
    logic [31:0] unknown;
    logic [31:0] closed;
    int unsigned truncations;
    int unsigned no_port;
    int unsigned over_count;
    int unsigned unattributed;
    int unsigned timeout_class;
    int unsigned lost;
    int unsigned expected_router;
    int unsigned expected_endpoint;

    for (int p = 1; p < NUM_PORTS; p++) begin
      logic [31:0] timeouts;
      logic [31:0] drops;
      apb.read(port_reg(p, IN_TRUNCATION), timeouts);
      apb.read(port_reg(p, DROP_NO_PORT), drops);
      note($sformatf("%s: port %0d IN_TRUNCATION %0d DROP_NO_PORT %0d", label, p, timeouts, drops));
    end
    apb.read(port_reg(port, LINK_REPLAY_TRUNCATED), replay_counted);
    apb.read(port_reg(port, LINK_REPLAY_UNRESOLVED), unresolved);
    apb.read(port_reg(port, IN_LINK_CLOSE), closed);
    apb.read(port_reg(port, LINK_REPLAY_UNKNOWN), unknown);
    if (unknown[7:0] != 0)
      fail($sformatf("%s: LINK_REPLAY_UNKNOWN[%0d] %0d after the retrain", label, port,
                     unknown[7:0]));
    expected_router = router_peer_kept ? count_set[SIDE_ROUTER][port].size() : 0;
    expected_endpoint = endpoint_peer_kept ? count_set[SIDE_ENDPOINT][port].size() : 0;
    if (unresolved != (router_peer_kept ? 0 : replay_set[SIDE_ROUTER][port].size()))
      fail($sformatf("%s: LINK_REPLAY_UNRESOLVED[%0d] is %0d, expected %0d", label, port,
                     unresolved, router_peer_kept ? 0 : replay_set[SIDE_ROUTER][port].size()));
    if (endpoint_replay_unresolved[port] !=
        (endpoint_peer_kept ? 0 : replay_set[SIDE_ENDPOINT][port].size()))
      fail($sformatf("%s: endpoint %0d counted %0d unresolved packets, expected %0d", label, port,
                     endpoint_replay_unresolved[port],
                     endpoint_peer_kept ? 0 : replay_set[SIDE_ENDPOINT][port].size()));
    read_sum(IN_TRUNCATION, -1, truncations);
    read_sum(DROP_NO_PORT, -1, no_port);

    over_count = 0;
    unattributed = 0;
    timeout_class = 0;
    lost = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      bit            intact;
      bit            in_router;
      bit            in_endpoint;
      bit            in_open;
      bit            in_peer_open;
      bit            toward;
      packet = scoreboard.sent[i];
      intact = packet.delivered == 1 && !packet.truncated;
      if (router_peer_kept) in_router = holds(count_set[SIDE_ROUTER][port], packet.id);
      else in_router = holds(replay_set[SIDE_ROUTER][port], packet.id);
      if (endpoint_peer_kept) in_endpoint = holds(count_set[SIDE_ENDPOINT][port], packet.id);
      else in_endpoint = holds(replay_set[SIDE_ENDPOINT][port], packet.id);
      in_open = holds(open_set[SIDE_ROUTER][port], packet.id);
      in_peer_open = holds(open_set[SIDE_ENDPOINT][port], packet.id);
      toward = 0;
      foreach (packet.legal_port[k]) if (packet.legal_port[k] == port) toward = 1;
      if (intact && ((in_router && router_peer_kept) || (in_endpoint && endpoint_peer_kept))) begin
        over_count++;
        if (over_count <= 5)
          note($sformatf("%s: %s delivered and also in the discarded %s replay buffer", label,
                         packet.describe(), in_router ? "router" : "endpoint"));
      end
      if (intact || packet.fate != FATE_DELIVER) continue;
      lost++;
      if (in_router || in_endpoint || in_open || in_peer_open) continue;
      if (holds(replay_set[SIDE_ROUTER][port], packet.id) ||
          holds(replay_set[SIDE_ENDPOINT][port], packet.id)) begin
        unattributed++;
        if (unattributed <= 5)
          fail($sformatf("%s: %s lost before the expected number of the peer", label,
                         packet.describe()));
        continue;
      end
      if (toward) begin
        timeout_class++;
        if (timeout_class <= 6)
          note($sformatf(
               "%s: %s toward port %0d lost, queued %0d, on rx pins %0d, head out %0d at port %0d, cut %0d",
               label,
               packet.describe(),
               port,
               packet.queued_cycle,
               longint'(packet.rx_pin_cycle),
               longint'(packet.tx_head_cycle),
               packet.out_port,
               packet.truncated
               ));
      end else begin
        unattributed++;
        if (unattributed <= 5)
          fail($sformatf("%s: %s lost with no counting cause", label, packet.describe()));
      end
    end

    $display(
        "SUMMARY %s: %0d packets lost or cut; replay windows at death hold %0d (router) and %0d (endpoint) packets, %0d and %0d to be counted, counted %0d and %0d; %0d open at the router input, %0d closed; %0d timed out or dropped toward the port, %0d counted; %0d delivered packets counted as truncated",
        label, lost, replay_set[SIDE_ROUTER][port].size(), replay_set[SIDE_ENDPOINT][port].size(),
        expected_router, expected_endpoint, replay_counted, endpoint_replay_truncated[port],
        open_set[SIDE_ROUTER][port].size(), closed, timeout_class, truncations + no_port,
        over_count);
    $display("FIGURE %s_delivered_but_counted_truncated %0d", label, over_count);
    if (track_death_cycle[SIDE_ROUTER][port] == NO_CYCLE)
      fail($sformatf("%s: router port %0d never retrained", label, port));
    if (replay_counted != expected_router)
      fail($sformatf("%s: LINK_REPLAY_TRUNCATED[%0d] is %0d, expected %0d", label, port,
                     replay_counted, expected_router));
    if (endpoint_replay_truncated[port] != expected_endpoint)
      fail($sformatf("%s: endpoint %0d counted %0d replay truncations, expected %0d", label, port,
                     endpoint_replay_truncated[port], expected_endpoint));
    if (closed != open_set[SIDE_ROUTER][port].size())
      fail($sformatf("%s: IN_LINK_CLOSE[%0d] is %0d, %0d packets were open at the input", label,
                     port, closed, open_set[SIDE_ROUTER][port].size()));
    if (over_count != 0)
      fail($sformatf("%s: %0d delivered packets also counted as truncated", label, over_count));
    if (timeout_class > truncations + no_port)
      fail($sformatf("%s: %0d packets toward the dead port lost, %0d timeouts and drops counted",
                     label, timeout_class, truncations + no_port));
  endtask

  // VC0 per source and destination row, in head order on the transmit pins
  function automatic void check_vc0_order(input string label);
    int unsigned     last_sequence[int unsigned];
    longint unsigned last_head    [int unsigned];
    int unsigned     checked;
    checked = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      int unsigned   key;
      packet = scoreboard.sent[i];
      if (packet.vc != VC_CONTROL || !packet.vc0_ordered || packet.data[0][32+H_PATH]) continue;
      if (packet.delivered != 1 || packet.truncated || packet.tx_head_cycle == NO_CYCLE) continue;
      key = (packet.source << 16) | 32'(packet.data[0][59:48]);
      if (last_head.exists(key) && packet.tx_head_cycle < last_head[key])
        fail($sformatf(
             "%s: %s (sequence %0d) left in cycle %0d, before sequence %0d of the same flow",
             label,
             packet.describe(),
             packet.vc0_sequence,
             packet.tx_head_cycle,
             last_sequence[key]
             ));
      last_head[key] = packet.tx_head_cycle;
      last_sequence[key] = packet.vc0_sequence;
      checked++;
    end
    $display("SUMMARY %s: VC0 order checked on %0d packets", label, checked);
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic for the fault tests
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] hop_to(input int unsigned target);
    int unsigned hops[PATH_HOPS];
    for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
    hops[0] = target;
    return path_header(1, hops);
  endfunction

  task automatic escape_stream(input int unsigned source, input int unsigned target);
    while (traffic_on) begin
      if (queued_packets(source, VC_ESCAPE) < 2)
        send(make_packet(source, VC_ESCAPE, hop_to(target), 32));
      @(posedge clk);
    end
  endtask

  task automatic row_stream(input int unsigned source, input int unsigned vc,
                            input int unsigned row, input int unsigned gap,
                            input int unsigned length);
    while (traffic_on) begin
      wait_cycles(gap / 2 + $urandom % gap);
      if (!traffic_on) break;
      send(make_packet(source, vc, logical_header(0, 0, 12'(row), 16'($urandom)),
                       length == 0 ? random_length() : length));
    end
  endtask

  task automatic background_except(input int unsigned quiet_port,
                                   input int unsigned gap_limit = 20);
    traffic_on = 1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (p == quiet_port) continue;
      fork
        automatic int unsigned source = p;
        run_traffic(source, 100000, MIX_TABLE, 0, 48, gap_limit);
      join_none
    end
  endtask

  task automatic stop_traffic();
    traffic_on = 0;
    wait_cycles(50);
  endtask

  // ---------------------------------------------------------------------------
  // Use case 3: link death
  // ---------------------------------------------------------------------------

  // A VC1 packet is open on port 5 when its link dies. The link either stays
  // dead past the packet timeout or comes back before it.
  task automatic death_escape(input string label, input bit returns);
    localparam int unsigned PORT = 5;
    localparam int unsigned SOURCE = 1;
    localparam int unsigned STALL_CYCLES = 64;
    localparam int unsigned SETUP_LIMIT = 4000;
    localparam int unsigned BEFORE_DEATH = 150;
    longint unsigned        cut;
    longint unsigned        masked;
    longint unsigned        truncated_at;
    longint unsigned        last_flit;
    longint unsigned        frozen;
    longint unsigned        timer_end;
    int unsigned            stalled;
    int unsigned            victim;
    int unsigned            victim_source;
    int unsigned            truncations;
    logic            [31:0] value;
    logic            [31:0] status;
    logic            [31:0] dropped_before;
    logic            [31:0] truncated_before;

    program_tables();
    model.flap_port = PORT;
    background_except(SOURCE);
    fork
      escape_stream(SOURCE, PORT);
      escape_stream(PORT, 2);
    join_none
    wait_cycles(1000);

    // Stop VC1 credits of the endpoint, so the router runs out of credit
    // inside a VC1 packet and holds the rest of it, then cut both directions
    // while the router also has a VC1 packet from the endpoint open. The
    // endpoint must hold the whole VC1 allowance, or the packet could move
    // on before the death.
    credit_freeze[PORT][VC_ESCAPE] = 1;
    frozen = cycle;
    stalled = 0;
    do begin
      link_word_t word;
      @(posedge clk);
      word = link_tx_word[PORT];
      if (link_tx_valid[PORT] && word.kind >= KIND_BODY && word.kind <= KIND_ERROR &&
          word.vc == VC_ESCAPE)
        stalled = 0;
      else stalled++;
    end while (!(stalled >= STALL_CYCLES && track_send_open[SIDE_ROUTER][PORT][VC_ESCAPE] != 0 &&
                 track_receive_open[SIDE_ENDPOINT][PORT][VC_ESCAPE] ==
                 track_send_open[SIDE_ROUTER][PORT][VC_ESCAPE] &&
                 track_receive_open[SIDE_ROUTER][PORT][VC_ESCAPE] != 0 &&
                 endpoint_buffered[PORT][VC_ESCAPE] == VC_RESERVED + SHARED_POOL) &&
               cycle < frozen + SETUP_LIMIT);
    victim = track_send_open[SIDE_ROUTER][PORT][VC_ESCAPE];
    $display("FIGURE small_%s_endpoint_vc1_held_flits %0d", label,
             endpoint_buffered[PORT][VC_ESCAPE]);
    if (stalled < STALL_CYCLES || victim == 0 || !scoreboard.packets.exists(victim) ||
        track_receive_open[SIDE_ENDPOINT][PORT][VC_ESCAPE] != victim ||
        track_receive_open[SIDE_ROUTER][PORT][VC_ESCAPE] == 0 ||
        endpoint_buffered[PORT][VC_ESCAPE] != VC_RESERVED + SHARED_POOL) begin
      fail($sformatf("%s: no VC1 packet held on port %0d behind a full VC1 allowance within %0d cycles",
                     label, PORT, SETUP_LIMIT));
      return;
    end
    victim_source = scoreboard.packets[victim].source;
    last_flit = track_last_word[victim];
    note($sformatf("%s: router holds the rest of %s, endpoint packet %08h open", label,
                   scoreboard.packets[victim].describe(),
                   track_receive_open[SIDE_ROUTER][PORT][VC_ESCAPE]));
    apb.read(port_reg(PORT, DROP_NO_PORT), dropped_before);
    apb.read(port_reg(victim_source, IN_TRUNCATION), truncated_before);
    arm_tracker(PORT);
    risk_port = PORT;
    scoreboard.mark_at_risk(PORT);
    cut = cycle;
    serdes_cut[0][PORT] = 1;
    serdes_cut[1][PORT] = 1;
    credit_freeze[PORT][VC_ESCAPE] = 0;

    // Cut but not yet declared dead: the port holds what is committed to it
    // and drops nothing at its output. Its link reads up until the death.
    wait_cycles(BEFORE_DEATH);
    apb.read(port_reg(PORT, DROP_NO_PORT), value);
    apb.read(port_reg(PORT, PORT_STATUS), status);
    if (status[PORT_STATUS_DEAD] || status[PORT_STATUS_MASKED])
      fail($sformatf("%s: status %08h %0d cycles after the cut, expected not dead",
                     label, status, BEFORE_DEATH));
    else if (value != dropped_before)
      fail($sformatf("%s: DROP_NO_PORT[%0d] rose from %0d to %0d before the death decision",
                     label, PORT, dropped_before, value));

    wait_masked(PORT, cut, {"small_", label}, masked);
    model.link_up[PORT] = 0;
    wait_cycles(MASK_CYCLES);
    masked_port = PORT;

    // The held VC1 packet is still open on both sides at the death. The
    // endpoint declares its own death some cycles before or after the router,
    // and its receive state is taken only then, so wait for both sides.
    while ((track_death_cycle[SIDE_ROUTER][PORT] == NO_CYCLE ||
            track_death_cycle[SIDE_ENDPOINT][PORT] == NO_CYCLE) && cycle < cut + 2 * DEATH_CYCLES)
      @(posedge clk);
    if (track_death_cycle[SIDE_ROUTER][PORT] == NO_CYCLE ||
        track_death_cycle[SIDE_ENDPOINT][PORT] == NO_CYCLE) begin
      fail($sformatf("%s: %s of port %0d not in training %0d cycles after the cut", label,
                     track_death_cycle[SIDE_ROUTER][PORT] == NO_CYCLE ? "router" : "endpoint",
                     PORT, 2 * DEATH_CYCLES));
      return;
    end
    if (death_send_open[SIDE_ROUTER][PORT][VC_ESCAPE] != victim) begin
      fail($sformatf("%s: VC1 packet open on port %0d at its death is %08h, expected %08h", label,
                     PORT, death_send_open[SIDE_ROUTER][PORT][VC_ESCAPE], victim));
      return;
    end
    if (!holds(open_set[SIDE_ENDPOINT][PORT], victim))
      fail($sformatf("%s: %s not open at the endpoint at the death, open there %p", label,
                     scoreboard.packets[victim].describe(), open_set[SIDE_ENDPOINT][PORT]));
    check_unknown(label, PORT);

    // The input timer restarts with each flit forwarded, which is a few
    // cycles before the flit reaches the pins
    timer_end = last_flit + TIMEOUT_CYCLES + TIMEOUT_RESOLUTION + APB_POLL_CYCLES;
    if (returns) begin
      // Back before the timer expires: the packet goes on, its rest leaves
      // the input and is dropped at the output, and nothing is truncated
      restore_link(PORT, {label, " restore"});
      if (cycle >= last_flit + TIMEOUT_CYCLES - 16)
        fail($sformatf("%s: link live again only %0d cycles after the last flit", label,
                       cycle - last_flit));
      while (cycle < timer_end + 100) @(posedge clk);
      apb.read(port_reg(victim_source, IN_TRUNCATION), value);
      if (value != truncated_before)
        fail($sformatf("%s: IN_TRUNCATION[%0d] rose from %0d to %0d after the link returned",
                       label, victim_source, truncated_before, value));
    end else begin
      // Dead past the timer: the packet is truncated at its input
      truncated_at = NO_CYCLE;
      do begin
        apb.read(port_reg(victim_source, IN_TRUNCATION), value);
        if (value != truncated_before) truncated_at = apb.last_setup_cycle;
      end while (truncated_at == NO_CYCLE && cycle < cut + 3 * TIMEOUT_CYCLES);
      if (truncated_at == NO_CYCLE) begin
        fail($sformatf("%s: %s never truncated", label, scoreboard.packets[victim].describe()));
      end else begin
        $display("FIGURE small_%s_last_flit_to_truncation_cycles %0d", label,
                 truncated_at - last_flit);
        if (value != truncated_before + 1)
          fail($sformatf("%s: IN_TRUNCATION[%0d] rose from %0d to %0d, expected one more", label,
                         victim_source, truncated_before, value));
        if (truncated_at + 16 < last_flit + TIMEOUT_CYCLES || truncated_at > timer_end)
          fail($sformatf(
               "%s: truncation %0d cycles after the last flit sent, expected %0d to %0d",
               label,
               truncated_at - last_flit,
               TIMEOUT_CYCLES - 16,
               TIMEOUT_CYCLES + TIMEOUT_RESOLUTION + APB_POLL_CYCLES
               ));
      end
      if (cycle < cut + 2600) wait_cycles(int'(cut + 2600 - cycle));
      restore_link(PORT, {label, " restore"});
    end

    wait_cycles(1500);
    stop_traffic();
    model.flap_port = -1;
    drain(label);
    check_delivery(label, lost_total);
    death_ledger(label, PORT, 1, 1);

    // Either way the endpoint closes the part it received
    if (!scoreboard.packets[victim].truncated || scoreboard.packets[victim].delivered != 0)
      fail($sformatf("%s: %s not cut at the endpoint", label, scoreboard.packets[victim].describe()));
    if (returns) begin
      read_sum(IN_TRUNCATION, -1, truncations);
      if (truncations != 0)
        fail($sformatf("%s: %0d packets truncated by their timer, the link returned first", label,
                       truncations));
    end
    apb.read_expect(port_reg(PORT, LINK_DEATH), 1, "LINK_DEATH");
    apb.read(IRQ_STATUS, value);
    if (value[1:0] != 2'b11 || (!returns && !value[IRQ_BIT_TRUNCATION]))
      fail($sformatf("%s: IRQ_STATUS %08h, expected death and mask%s", label, value,
                     returns ? "" : " and truncation"));
    credit_probe(1, PORT, label);
  endtask

  // Two links of one group carry VC0 and VC1 for one row, and the first dies
  task automatic group_death(input string label, input bit backlog);
    route_entry_t           entry;
    longint unsigned        cut;
    longint unsigned        masked;
    int unsigned            late_worst;
    int unsigned            early_worst;
    int unsigned            moved;
    int unsigned            over;

    program_tables();
    apb.write(link_group(GROUP_SECOND), GROUP_FIRST);
    model.link_group[GROUP_SECOND] = GROUP_FIRST;
    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(GROUP_FIRST);
    entry.escape_port = PORT_W'(GROUP_FIRST);
    entry.minimal[GROUP_FIRST] = 1'b1;
    entry.minimal[GROUP_SECOND] = 1'b1;
    write_row(GROUP_ROW, 0, entry);
    entry.vc0_port = PORT_W'(GROUP_SECOND);
    entry.escape_port = PORT_W'(GROUP_SECOND);
    write_row(OTHER_ROW, 0, entry);
    model.flap_port = GROUP_FIRST;

    // VC0 sources hold back their own credits on the first link when a
    // backlog is wanted, so VC0 waits in the router behind the dying link
    if (backlog) credit_hold_percent[GROUP_FIRST][VC_CONTROL] = 85;
    background_except(0);
    for (int p = 1; p <= 4; p++) begin
      fork
        automatic int unsigned source = p;
        row_stream(source, VC_CONTROL, GROUP_ROW, backlog ? 150 : 200, 8);
        row_stream(source, VC_CONTROL, OTHER_ROW, 300, 8);
        row_stream(source, VC_ESCAPE, GROUP_ROW, 120, 0);
      join_none
    end
    wait_cycles(2000);

    arm_tracker(GROUP_FIRST);
    risk_port = GROUP_FIRST;
    scoreboard.mark_at_risk(GROUP_FIRST);
    cut = cycle;
    serdes_cut[0][GROUP_FIRST] = 1;
    serdes_cut[1][GROUP_FIRST] = 1;
    wait_masked(GROUP_FIRST, cut, {"small_", label}, masked);
    model.link_up[GROUP_FIRST] = 0;
    wait_cycles(MASK_CYCLES);
    masked_port = GROUP_FIRST;
    while (track_death_cycle[SIDE_ROUTER][GROUP_FIRST] == NO_CYCLE && cycle < cut + 2 * DEATH_CYCLES)
      @(posedge clk);
    check_unknown(label, GROUP_FIRST);
    wait_cycles(2600);

    restore_link(GROUP_FIRST, {label, " restore"});
    wait_cycles(3000);
    stop_traffic();
    model.flap_port = -1;
    drain(label);
    check_delivery(label, lost_total);

    // After the mask, VC0 for the row leaves on the second link of the group
    late_worst = 0;
    early_worst = 0;
    moved = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      int unsigned   latency;
      packet = scoreboard.sent[i];
      if (packet.vc != VC_CONTROL || packet.data[0][32+H_PATH] || packet.data[0][59:48] != GROUP_ROW)
        continue;
      if (packet.rx_pin_cycle == NO_CYCLE || packet.rx_pin_cycle < masked + MASK_CYCLES ||
          packet.rx_pin_cycle >= recovered_cycle)
        continue;
      if (packet.delivered != 1 || packet.truncated) begin
        fail($sformatf("%s: %s entered after the mask and was lost", label, packet.describe()));
        continue;
      end
      if (packet.out_port != GROUP_SECOND && packet.tx_head_cycle < recovered_cycle)
        fail($sformatf("%s: %s left on port %0d while port %0d was masked", label,
                       packet.describe(), packet.out_port, GROUP_FIRST));
      moved++;
      latency = int'(packet.tx_tail_cycle - packet.rx_pin_cycle);
      if (packet.rx_pin_cycle > masked + TIMEOUT_CYCLES + TIMEOUT_RESOLUTION + 200) begin
        if (latency > late_worst) late_worst = latency;
      end else if (latency > early_worst) early_worst = latency;
    end
    $display("FIGURE small_%s_vc0_moved_packets %0d", label, moved);
    $display("FIGURE small_%s_vc0_tail_after_mask_max_cycles %0d", label, early_worst);
    $display("FIGURE small_%s_vc0_tail_after_timeout_max_cycles %0d", label, late_worst);
    if (moved == 0) fail($sformatf("%s: no VC0 packet for the row moved to the second link", label));

    // The four sources put about 30% VC0 load on the second link on top of
    // the VC0 that queued while the group was closed, so each tail is held
    // to the bound of the group rule rather than to a fixed figure
    $display("FIGURE small_%s_vc0_heads_before_settle %0d", label,
             group_early_heads(label, masked - MASK_CYCLES - APB_POLL_CYCLES,
                               masked + APB_POLL_CYCLES));
    group_tail_check(label, masked, group_open_by(masked), over);
    check_vc0_order(label);
    death_ledger(label, GROUP_FIRST, 1, 1);
    credit_probe(1, GROUP_FIRST, label);
  endtask

  // ---------------------------------------------------------------------------
  // Use case 4: upsets forced into storage
  // ---------------------------------------------------------------------------

  localparam int unsigned DATA_LSB = KIND_W;

  // Stall port UPSET_TARGET on VC2 so packets from UPSET_PORT wait in its buffer
  task automatic fill_buffer(input int unsigned packets, input int unsigned length);
    credit_freeze[UPSET_TARGET][VC_ADAPTIVE_A] = 1;
    for (int n = 0; n < packets; n++)
      send(make_packet(UPSET_PORT, VC_ADAPTIVE_A, hop_to(UPSET_TARGET), length));
    wait_cycles(1500);
  endtask

  function automatic int find_slot(input logic [63:0] data);
    flit_word_t word;
    int         found;
    found = -1;
    for (int i = 0; i < INBUF_SLOTS; i++) begin
      word = dut.g_input[UPSET_PORT].u_inbuf.u_data_ram.g_array.mem[i];
      if (word.flit.data == data) begin
        if (found >= 0) return -2;
        found = i;
      end
    end
    return found;
  endfunction

  function automatic void flip_slot(input int slot, input int unsigned first,
                                    input int unsigned second);
    dut.g_input[UPSET_PORT].u_inbuf.u_data_ram.g_array.mem[slot][first] =
        ~dut.g_input[UPSET_PORT].u_inbuf.u_data_ram.g_array.mem[slot][first];
    if (second != first)
      dut.g_input[UPSET_PORT].u_inbuf.u_data_ram.g_array.mem[slot][second] =
          ~dut.g_input[UPSET_PORT].u_inbuf.u_data_ram.g_array.mem[slot][second];
  endfunction

  // Packets from UPSET_PORT that are wholly inside its buffer
  function automatic void waiting_packets(output hmk_top_packet waiting[$]);
    waiting.delete();
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.source != UPSET_PORT || packet.tx_head_cycle != NO_CYCLE) continue;
      if (packet.rx_pin_cycle == NO_CYCLE) continue;
      waiting.push_back(packet);
    end
  endfunction

  task automatic test_upset_inbuf();
    hmk_top_packet waiting[$];
    hmk_top_packet head_single;
    hmk_top_packet head_double;
    hmk_top_packet body_single;
    hmk_top_packet body_double;
    int            slot;
    logic   [31:0] value;
    logic   [15:0] allowed[$];

    fill_buffer(110, 6);
    waiting_packets(waiting);
    note($sformatf("upset_inbuf: %0d packets wait in the buffer of port %0d", waiting.size(),
                   UPSET_PORT));
    if (waiting.size() < 12) begin
      fail("upset_inbuf: too few packets held in the buffer");
      return;
    end

    // Deep in the queue, away from the staging registers
    head_single = waiting[4];
    head_double = waiting[6];
    body_single = waiting[8];
    body_double = waiting[10];

    slot = find_slot(head_single.data[0]);
    if (slot < 0) fail("upset_inbuf: head not found in the buffer");
    else flip_slot(slot, DATA_LSB + 40, DATA_LSB + 40);
    slot = find_slot(head_double.data[0]);
    if (slot < 0) fail("upset_inbuf: head not found in the buffer");
    else flip_slot(slot, DATA_LSB + 3, DATA_LSB + 50);
    slot = find_slot(body_single.data[3]);
    if (slot < 0) fail("upset_inbuf: body not found in the buffer");
    else flip_slot(slot, DATA_LSB + 7, DATA_LSB + 7);
    slot = find_slot(body_double.data[3]);
    if (slot < 0) fail("upset_inbuf: body not found in the buffer");
    else flip_slot(slot, DATA_LSB + 7, DATA_LSB + 60);
    head_double.at_risk = 1;
    body_double.at_risk = 1;

    credit_freeze[UPSET_TARGET][VC_ADAPTIVE_A] = 0;
    drain("upset_inbuf");
    check_delivery("upset_inbuf", lost_total);
    if (head_double.delivered != 0 || head_double.truncated || head_double.tx_head_cycle != NO_CYCLE)
      fail($sformatf("upset_inbuf: %s with a double error in its head left the router",
                     head_double.describe()));
    if (!body_double.truncated || body_double.cut_index != 3)
      fail($sformatf("upset_inbuf: %s with a double error in flit 3: truncated %0d after %0d flits",
                     body_double.describe(), body_double.truncated, body_double.cut_index));
    if (head_single.delivered != 1 || body_single.delivered != 1)
      fail("upset_inbuf: a packet with a single error was not delivered intact");
    apb.read_expect(port_reg(UPSET_PORT, IN_ECC_CORRECTED), 2, "IN_ECC_CORRECTED");
    apb.read_expect(port_reg(UPSET_PORT, IN_HEAD_DISCARD), 1, "IN_HEAD_DISCARD");
    apb.read_expect(port_reg(UPSET_PORT, IN_BODY_ERROR), 1, "IN_BODY_ERROR");
    apb.read_expect(port_reg(UPSET_TARGET, OUT_ERROR_END), 1, "OUT_ERROR_END");
    allowed = {IN_HEAD_DISCARD, IN_BODY_ERROR, OUT_ERROR_END};
    expect_quiet("upset_inbuf", allowed);
    apb.read(IRQ_STATUS, value);
    if (!value[IRQ_BIT_UNCORRECTABLE])
      fail($sformatf("upset_inbuf: IRQ_STATUS %08h without UNCORRECTABLE", value));

    // One flipped bit in every word of the data, pointer and free-list RAMs
    fill_buffer(110, 6);
    for (int i = 0; i < INBUF_SLOTS; i++) begin
      int unsigned bit_index;
      bit_index = $urandom % $bits(dut.g_input[UPSET_PORT].u_inbuf.u_data_ram.g_array.mem[0]);
      dut.g_input[UPSET_PORT].u_inbuf.u_data_ram.g_array.mem[i][bit_index] =
          ~dut.g_input[UPSET_PORT].u_inbuf.u_data_ram.g_array.mem[i][bit_index];
      bit_index = $urandom % $bits(dut.g_input[UPSET_PORT].u_inbuf.u_next_ram.g_array.mem[0]);
      dut.g_input[UPSET_PORT].u_inbuf.u_next_ram.g_array.mem[i][bit_index] =
          ~dut.g_input[UPSET_PORT].u_inbuf.u_next_ram.g_array.mem[i][bit_index];
      bit_index = $urandom %
          $bits(dut.g_input[UPSET_PORT].u_inbuf.u_alloc.u_free_ram.g_array.mem[0]);
      dut.g_input[UPSET_PORT].u_inbuf.u_alloc.u_free_ram.g_array.mem[i][bit_index] =
          ~dut.g_input[UPSET_PORT].u_inbuf.u_alloc.u_free_ram.g_array.mem[i][bit_index];
    end
    credit_freeze[UPSET_TARGET][VC_ADAPTIVE_A] = 0;
    drain("upset_inbuf every word");
    check_delivery("upset_inbuf every word", lost_total);
    if (lost_total != 2)
      fail($sformatf("upset_inbuf: %0d packets lost or cut, expected the 2 of the first part",
                     lost_total));
    apb.read(port_reg(UPSET_PORT, IN_ECC_CORRECTED), value);
    $display("SUMMARY upset_inbuf: IN_ECC_CORRECTED %0d after one flip in every word", value);
    if (value <= 2) fail("upset_inbuf: corrections in every word not counted");
    expect_quiet("upset_inbuf every word", allowed);
    apb.read_expect(port_reg(UPSET_PORT, IN_FLUSH), 0, "IN_FLUSH");
    credit_probe(UPSET_PORT, UPSET_TARGET, "upset_inbuf");
  endtask

  // Two flipped bits in every pointer or free-list word flush the port
  task automatic upset_pointer_double(input string label, input bit free_list);
    localparam int unsigned HELD_FLITS = 120;
    localparam int unsigned POINTER_SPAN = 2 * INBUF_SLOTS;
    localparam int unsigned FILL_SOURCE = 3;
    localparam int unsigned FILL_PACKETS = 30;
    int unsigned     read_pointer;
    int unsigned     write_pointer;
    int unsigned     listed;
    int unsigned     slot;
    int unsigned     router_share;
    int unsigned     endpoint_share;
    longint unsigned flush_seen;
    hmk_top_packet waiting[$];
    logic   [31:0] flushed;
    logic   [31:0] closed;
    logic   [31:0] value;
    int unsigned   vanished;
    int unsigned   cut;

    if (free_list) begin
      // Slots come from the fresh counter only while the free list is empty,
      // so the list holds as many words as the port ever stored at once. It
      // is filled by holding FILL_PACKETS packets in the port behind a target
      // whose VC2 credits are used up, and draining them. The word to be
      // read after HELD_FLITS stored flits is then flipped while the port is
      // idle, and the held packets again wait behind the stopped target, so
      // that every flit is stored.
      credit_freeze[UPSET_TARGET][VC_ADAPTIVE_A] = 1;
      for (int n = 0; n < 75; n++)
        send(make_packet(FILL_SOURCE, VC_ADAPTIVE_A, hop_to(UPSET_TARGET), 6));
      wait_cycles(1000);
      for (int n = 0; n < FILL_PACKETS; n++)
        send(make_packet(UPSET_PORT, VC_ADAPTIVE_A, hop_to(UPSET_TARGET), 6));
      wait_cycles(1500);
      drain({label, " fill"});
      read_pointer = 32'(dut.g_input[UPSET_PORT].u_inbuf.u_alloc.state_q.read_pointer);
      write_pointer = 32'(dut.g_input[UPSET_PORT].u_inbuf.u_alloc.state_q.write_pointer);
      listed = (write_pointer + POINTER_SPAN - read_pointer) % POINTER_SPAN;
      $display("FIGURE small_%s_free_list_words %0d", label, listed);
      if (listed <= HELD_FLITS) begin
        fail($sformatf("%s: free list holds %0d words, %0d needed", label, listed, HELD_FLITS + 1));
        return;
      end
      slot = (read_pointer + HELD_FLITS) % INBUF_SLOTS;
      note($sformatf("%s: free list pointers %0d to %0d, word %0d flipped", label, read_pointer,
                     write_pointer, slot));
      arm_tracker(UPSET_PORT);
      risk_port = UPSET_PORT;
      scoreboard.mark_at_risk(UPSET_PORT);
      dut.g_input[UPSET_PORT].u_inbuf.u_alloc.u_free_ram.g_array.mem[slot][1:0] =
          ~dut.g_input[UPSET_PORT].u_inbuf.u_alloc.u_free_ram.g_array.mem[slot][1:0];
      credit_freeze[UPSET_TARGET][VC_ADAPTIVE_A] = 1;
      for (int n = 0; n < 75; n++)
        send(make_packet(FILL_SOURCE, VC_ADAPTIVE_A, hop_to(UPSET_TARGET), 6));
      wait_cycles(1000);
      for (int n = 0; n < 40; n++) begin
        hmk_top_packet packet;
        packet = make_packet(UPSET_PORT, VC_ADAPTIVE_A, hop_to(UPSET_TARGET), 6);
        send(packet);
        waiting.push_back(packet);
      end
      wait_cycles(1500);
      flush_seen = track_death_cycle[SIDE_ROUTER][UPSET_PORT];
    end else begin
      fill_buffer(110, 6);
      waiting_packets(waiting);
      arm_tracker(UPSET_PORT);
      risk_port = UPSET_PORT;
      scoreboard.mark_at_risk(UPSET_PORT);
      for (int i = 0; i < INBUF_SLOTS; i++)
        dut.g_input[UPSET_PORT].u_inbuf.u_next_ram.g_array.mem[i][1:0] =
            ~dut.g_input[UPSET_PORT].u_inbuf.u_next_ram.g_array.mem[i][1:0];
    end
    credit_freeze[UPSET_TARGET][VC_ADAPTIVE_A] = 0;

    // More traffic through the port after it recovers
    wait_cycles(2000);
    wait_links_up(label);
    recovered_cycle = cycle;
    risk_port = -2;
    for (int n = 0; n < 20; n++)
      send(make_packet(UPSET_PORT, VC_ADAPTIVE_A, hop_to(UPSET_TARGET), 6));
    drain(label);
    check_delivery(label, lost_total);

    vanished = 0;
    cut = 0;
    foreach (waiting[i]) begin
      if (waiting[i].truncated) cut++;
      else if (waiting[i].delivered == 0) vanished++;
    end
    apb.read(port_reg(UPSET_PORT, IN_FLUSH), flushed);
    apb.read(port_reg(UPSET_PORT, IN_LINK_CLOSE), closed);
    $display(
        "SUMMARY %s: %0d packets held, %0d vanished, %0d cut; IN_FLUSH %0d, IN_LINK_CLOSE %0d, endpoint replay truncations %0d",
        label, waiting.size(), vanished, cut, flushed, closed, endpoint_replay_truncated[UPSET_PORT]);
    apb.read(IRQ_STATUS, value);
    if (!value[IRQ_BIT_FLUSH]) fail($sformatf("%s: IRQ_STATUS %08h without FLUSH", label, value));
    if (flushed + closed == 0) fail($sformatf("%s: no packet flushed", label));
    // Packets still in the endpoint replay buffer at the retrain may vanish
    // without reaching the router buffer
    if (flushed + (free_list ? endpoint_replay_truncated[UPSET_PORT] : 0) < vanished)
      fail($sformatf("%s: %0d held packets vanished, IN_FLUSH %0d", label, vanished, flushed));
    if (closed < cut)
      fail($sformatf("%s: %0d held packets cut, IN_LINK_CLOSE %0d", label, cut, closed));
    if (lost_total > flushed + closed + endpoint_replay_truncated[UPSET_PORT])
      fail($sformatf("%s: %0d packets lost, %0d counted", label, lost_total,
                     flushed + closed + endpoint_replay_truncated[UPSET_PORT]));
    // The restart keeps the expected number e of the router INIT. A lost
    // packet whose head the router accepted, before e, is counted by its
    // flush, and one whose head lies at or after e by the endpoint replay
    // window. Arrival time on the pins does not decide it, because the link
    // accepts words until the restart starts.
    if (free_list) begin
      router_share = 0;
      endpoint_share = 0;
      foreach (waiting[i]) begin
        if (waiting[i].delivered == 1 && !waiting[i].truncated) continue;
        if (holds(count_set[SIDE_ENDPOINT][UPSET_PORT], waiting[i].id)) endpoint_share++;
        else router_share++;
      end
      $display(
          "SUMMARY %s: router port retrained in cycle %0d with expected number %0d, %0d lost packets before it, %0d at or after it",
          label, flush_seen, track_peer_expected[SIDE_ENDPOINT][UPSET_PORT], router_share,
          endpoint_share);
      if (flush_seen == NO_CYCLE) fail($sformatf("%s: port %0d never retrained", label, UPSET_PORT));
      if (flushed + closed != router_share)
        fail($sformatf("%s: IN_FLUSH + IN_LINK_CLOSE %0d, %0d lost packets had their head accepted",
                       label, flushed + closed, router_share));
      if (endpoint_replay_truncated[UPSET_PORT] != count_set[SIDE_ENDPOINT][UPSET_PORT].size())
        fail($sformatf("%s: endpoint counted %0d replay truncations, %0d heads at or after %0d",
                       label, endpoint_replay_truncated[UPSET_PORT],
                       count_set[SIDE_ENDPOINT][UPSET_PORT].size(),
                       track_peer_expected[SIDE_ENDPOINT][UPSET_PORT]));
    end
    credit_probe(UPSET_PORT, UPSET_TARGET, label);
  endtask

  // Route table rows: single flips corrected and written back, double flips
  // drop the packets of the row
  task automatic test_upset_table();
    localparam int unsigned ROW = 77;
    route_entry_t           entry[2];
    table_row_t             stored;
    table_row_t             original;
    int                     bank;
    int                     index;
    logic            [31:0] value;
    logic            [31:0] dropped;
    int unsigned            uncorrectable;
    int unsigned            poisoned;
    logic            [15:0] allowed  [$];

    simple_tables();
    for (int e = 0; e < 2; e++) begin
      entry[e] = '0;
      entry[e].valid = 1'b1;
      entry[e].vc0_port = PORT_W'(3 + e);
      entry[e].escape_port = PORT_W'(4 - e);
      entry[e].minimal = 8'b0101_1000;
      entry[e].nonminimal = 8'b1000_0010 | 8'(e << 5);
      write_row(ROW, e, entry[e]);
    end
    apb.write(SCRUB_INTERVAL, 32'd2);

    // Locate the row by content
    bank  = -1;
    index = -1;
    for (int b = 0; b < 2; b++)
      for (int i = 0; i < BANK_ROWS; i++) begin
        if (b == 0) stored = dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[i];
        else stored = dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[i];
        if (stored.epoch0.entry == entry[0] && stored.epoch1.entry == entry[1]) begin
          bank  = b;
          index = i;
        end
      end
    if (bank < 0) begin
      fail("upset_table: row not found in the table RAM");
      return;
    end
    note($sformatf("upset_table: row %0d stored in bank %0d word %0d", ROW, bank, index));

    // Single flip in each half, under traffic to the row
    //
    // VC0 of the row leaves only on port 3, and seven streams of 10.2 flits
    // per 149.5 cycles offer it 0.48 flit per cycle, half its link rate of
    // 0.968 after control words. Strict VC0 priority gives waiting bulk heads
    // no cycle at an output that VC0 alone fills, and their timers cut them.
    traffic_on = 1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        row_stream(source, VC_CONTROL, ROW, 150, 0);
        row_stream(source, VC_ADAPTIVE_B, ROW, 60, 0);
      join_none
    end
    wait_cycles(500);
    if (bank == 0) begin
      original = dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index];
      dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index][5] =
          ~dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index][5];
      dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index][$bits(entry_word_t)+2] =
          ~dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index][$bits(entry_word_t)+2];
    end else begin
      original = dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index];
      dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index][5] =
          ~dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index][5];
      dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index][$bits(entry_word_t)+2] =
          ~dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index][$bits(entry_word_t)+2];
    end
    wait_cycles(3000);
    stored = bank == 0 ? dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index] :
        dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index];
    if (stored != original)
      fail("upset_table: single flips not written back by the scrubber");
    apb.read(TABLE_LOOKUP_CORRECTED, value);
    apb.read(TABLE_SCRUB_CORRECTED, dropped);
    $display("SUMMARY upset_table: single flips, %0d lookups corrected, %0d rows scrubbed", value,
             dropped);
    if (dropped == 0) fail("upset_table: scrubber correction not counted");

    // Double flip in both halves: every packet to the row is dropped
    stop_traffic();
    drain("upset_table single");
    check_delivery("upset_table single", lost_total);
    if (lost_total != 0) fail($sformatf("upset_table: %0d packets lost after single flips", lost_total));
    if (bank == 0) begin
      dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index][1:0] =
          ~dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index][1:0];
      dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index][$bits(entry_word_t)+1-:2] =
          ~dut.g_group[0].u_table.g_bank[0].u_ram.g_array.mem[index][$bits(entry_word_t)+1-:2];
    end else begin
      dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index][1:0] =
          ~dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index][1:0];
      dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index][$bits(entry_word_t)+1-:2] =
          ~dut.g_group[0].u_table.g_bank[1].u_ram.g_array.mem[index][$bits(entry_word_t)+1-:2];
    end
    poisoned = 0;
    for (int n = 0; n < 40; n++) begin
      hmk_top_packet packet;
      packet = make_packet(1 + n % LINKS, n % NUM_VCS, logical_header(0, 0, 12'(ROW), 16'(n)),
                           1 + n % 5);
      send(packet);
      packet.at_risk = 1;
      poisoned++;
      wait_cycles(20);
    end
    drain("upset_table double");
    check_delivery("upset_table double", lost_total);
    read_sum(DROP_UNCORRECTABLE, -1, uncorrectable);
    apb.read(TABLE_SCRUB_UNCORRECTABLE, dropped);
    $display("SUMMARY upset_table: double flips, %0d packets sent to the row, %0d dropped as uncorrectable, %0d scrubber finds",
             poisoned, uncorrectable, dropped);
    if (uncorrectable != poisoned || lost_total != poisoned)
      fail($sformatf("upset_table: %0d packets to the damaged row, %0d lost, DROP_UNCORRECTABLE %0d",
                     poisoned, lost_total, uncorrectable));
    if (dropped == 0) fail("upset_table: scrubber did not count the damaged row");
    apb.read(IRQ_STATUS, value);
    if (!value[IRQ_BIT_UNCORRECTABLE])
      fail($sformatf("upset_table: IRQ_STATUS %08h without UNCORRECTABLE", value));

    // A rewrite repairs the row
    write_row(ROW, 0, entry[0]);
    write_row(ROW, 1, entry[1]);
    for (int n = 0; n < 20; n++)
      send(make_packet(1 + n % LINKS, n % NUM_VCS, logical_header(0, 0, 12'(ROW), 16'(n)), 3));
    drain("upset_table rewrite");
    check_delivery("upset_table rewrite", lost_total);
    if (lost_total != poisoned) fail("upset_table: packets lost after the row was rewritten");
    allowed = {DROP_UNCORRECTABLE};
    expect_quiet("upset_table", allowed);
  endtask

  // Crossbar output register and output FIFO words, hit while a body passes
  task automatic test_upset_xbar();
    hmk_top_packet packet[4];
    int unsigned   hit;
    logic   [31:0] value;
    logic   [15:0] allowed[$];

    for (int k = 0; k < 4; k++) begin
      packet[k] = make_packet(UPSET_PORT, VC_ADAPTIVE_A, hop_to(UPSET_TARGET), 12);
      send(packet[k]);
      if (k >= 2) packet[k].at_risk = 1;

      // One bit of flit 5 in data or check (k < 2), then two bits
      hit = 0;
      while (!hit && cycle < 200000) begin
        xbar_word_t word;
        @(negedge clk);
        word = dut.g_switch.u_switch.u_xbar.out_word[UPSET_TARGET];
        if (dut.g_switch.u_switch.u_xbar.out_valid[UPSET_TARGET] && word.flit.flit.data == packet[k].data[5])
        begin
          case (k)
            0: word.flit.flit.data[20] = ~word.flit.flit.data[20];
            1: word.check[0] = ~word.check[0];
            2: word.flit.flit.data[41:40] = ~word.flit.flit.data[41:40];
            default: begin
              word.flit.flit.data[23] = ~word.flit.flit.data[23];
              word.check[0] = ~word.check[0];
            end
          endcase
          dut.g_switch.u_switch.u_xbar.out_word[UPSET_TARGET] = word;
          hit = 1;
        end
      end
      if (!hit) fail("upset_xbar: flit never seen at the crossbar output");
      drain($sformatf("upset_xbar %0d", k));
    end
    check_delivery("upset_xbar", lost_total);
    for (int k = 0; k < 4; k++) begin
      if (k < 2 && (packet[k].delivered != 1 || packet[k].truncated))
        fail($sformatf("upset_xbar: %s with a single error not delivered intact",
                       packet[k].describe()));
      if (k >= 2 && (!packet[k].truncated || packet[k].cut_index != 5))
        fail($sformatf("upset_xbar: %s with a double error: truncated %0d after %0d flits",
                       packet[k].describe(), packet[k].truncated, packet[k].cut_index));
    end
    apb.read_expect(port_reg(UPSET_TARGET, OUT_ECC_CORRECTED), 2, "OUT_ECC_CORRECTED");
    apb.read_expect(port_reg(UPSET_TARGET, OUT_XBAR_ERROR), 2, "OUT_XBAR_ERROR");
    apb.read_expect(port_reg(UPSET_TARGET, OUT_ERROR_END), 2, "OUT_ERROR_END");
    allowed = {OUT_XBAR_ERROR, OUT_ERROR_END, IN_BODY_ERROR};
    expect_quiet("upset_xbar", allowed);
    apb.read(IRQ_STATUS, value);
    if (!value[IRQ_BIT_UNCORRECTABLE])
      fail($sformatf("upset_xbar: IRQ_STATUS %08h without UNCORRECTABLE", value));
  endtask

  // One copy of a voted register flipped at a time, under traffic
  `define HMK_FLIP_COPY(path) \
    begin \
      int unsigned copy_index; \
      int unsigned bit_index; \
      copy_index = $urandom % 3; \
      bit_index = $urandom % $bits(path.copy_q[0]); \
      path.copy_q[copy_index][bit_index] = ~path.copy_q[copy_index][bit_index]; \
    end

  // One bit of one copy kept wrong for a number of cycles by flipping it
  // again after each rising edge, since the vote rewrites every copy
  `define HMK_HOLD_COPY(path, cycles) \
    begin \
      int unsigned copy_index; \
      int unsigned bit_index; \
      copy_index = $urandom % 3; \
      bit_index = $urandom % $bits(path.copy_q[0]); \
      for (int c = 0; c < cycles; c++) begin \
        if (c != 0) @(negedge clk); \
        path.copy_q[copy_index][bit_index] = ~path.copy_q[copy_index][bit_index]; \
      end \
    end

  // One bit of a coded counter, in its data or its check bits
  `define HMK_FLIP_CODED(path) \
    begin \
      int unsigned bit_index; \
      bit_index = $urandom % ($bits(path.data_q) + $bits(path.check_q)); \
      if (bit_index < $bits(path.data_q)) path.data_q[bit_index] = ~path.data_q[bit_index]; \
      else \
        path.check_q[bit_index-$bits(path.data_q)] = ~path.check_q[bit_index-$bits(path.data_q)]; \
    end

  // Groups 0 and 1 count in VOTE_CORRECTED and 2 to 5 in IN_ECC_CORRECTED of
  // their port. Groups 6 to 14 have no counter named for them, and a
  // repaired copy is expected in VOTE_CORRECTED.
  task automatic test_upset_voted(input string label, input int unsigned first_group,
                                  input int unsigned last_group);
    localparam int unsigned GROUPS = 15;
    localparam int unsigned INBUF_PORT = 3;
    int unsigned flips[GROUPS];
    int unsigned voted;
    int unsigned buffered;
    int unsigned other;
    logic [31:0] value;
    logic [31:0] corrected;

    program_tables();
    apb.write(NONMINIMAL_BIAS, 32'd4);
    start_background();
    wait_cycles(1000);
    for (int g = 0; g < GROUPS; g++) flips[g] = 0;
    for (int n = 0; n < 390; n++) begin
      int unsigned g;
      @(negedge clk);
      g = first_group + $urandom % (last_group - first_group + 1);
      flips[g]++;
      case (g)
        0: `HMK_FLIP_COPY(dut.u_fault.u_config)
        1: `HMK_FLIP_COPY(dut.u_fault.g_port[5].u_state)
        2: `HMK_FLIP_COPY(dut.g_input[INBUF_PORT].u_inbuf.u_port)
        3: `HMK_FLIP_COPY(dut.g_input[INBUF_PORT].u_inbuf.u_alloc.u_state)
        4: `HMK_FLIP_COPY(dut.g_input[INBUF_PORT].u_inbuf.g_vc[2].u_vc.u_state)
        5: `HMK_FLIP_COPY(dut.g_input[INBUF_PORT].u_inbuf.g_vc[0].u_vc.u_state)
        6: `HMK_FLIP_COPY(dut.g_switch.u_switch.u_swalloc.u_pick)
        7: `HMK_FLIP_COPY(dut.g_switch.u_switch.u_xbar.u_valid)
        8: `HMK_FLIP_COPY(dut.g_output[4].u_outq.u_mirror)
        9: `HMK_FLIP_COPY(dut.g_output[4].u_outq.u_send_state)
        10: `HMK_FLIP_COPY(dut.g_output[2].u_outq.u_check_state)
        11: `HMK_FLIP_COPY(dut.g_switch.u_switch.g_vcalloc[6].u_vcalloc.u_state)
        12: `HMK_FLIP_COPY(dut.g_link[2].u_link.u_rx.u_state)
        13: `HMK_FLIP_COPY(dut.g_link[3].u_link.u_rx.u_result)
        default: `HMK_FLIP_COPY(dut.g_link[4].u_link.u_tx.u_held)
      endcase
      wait_cycles(20 + $urandom % 20);
    end
    traffic_on = 0;
    drain(label);
    check_delivery(label, lost_total);
    if (lost_total != 0) fail($sformatf("%s: %0d packets lost", label, lost_total));

    voted = flips[0] + flips[1];
    buffered = flips[2] + flips[3] + flips[4] + flips[5];
    other = 0;
    for (int g = 6; g < GROUPS; g++) other += flips[g];
    apb.read(VOTE_CORRECTED, value);
    apb.read(port_reg(INBUF_PORT, IN_ECC_CORRECTED), corrected);
    $display(
        "SUMMARY %s: %0d copy flips in configuration and link state, %0d in buffer state, %0d elsewhere; VOTE_CORRECTED %0d, IN_ECC_CORRECTED[%0d] %0d",
        label, voted, buffered, other, value, INBUF_PORT, corrected);
    if (value != voted + other)
      fail($sformatf("%s: VOTE_CORRECTED %0d for %0d flips", label, value, voted + other));
    if (corrected != buffered)
      fail($sformatf("%s: IN_ECC_CORRECTED[%0d] %0d for %0d flips", label, INBUF_PORT,
                     corrected, buffered));
    for (int p = 1; p < NUM_PORTS; p++)
    if (p != INBUF_PORT) apb.read_expect(port_reg(p, IN_ECC_CORRECTED), 0, "IN_ECC_CORRECTED");
    check_counters(label, 1);
    credit_probe(1, 4, label);
  endtask

  // One copy flipped in the route, table, timer and management groups, and
  // one bit of a coded statistics counter, under traffic, table and register
  // accesses and in-band requests. Each flip adds exactly one to
  // VOTE_CORRECTED.
  task automatic test_upset_groups();
    localparam int unsigned GROUPS = 26;
    localparam int unsigned FLIPS = 520;
    int unsigned flips[GROUPS];
    int unsigned held;
    int unsigned total;
    // Static, because the simulator gives a forked process its own copy of
    // the automatic variables it reads
    static bit   accesses_on;
    static bit   accesses_done;
    logic [31:0] value;
    logic [31:0] zero_path;
    int unsigned hops[PATH_HOPS];

    program_tables();
    apb.write(NONMINIMAL_BIAS, 32'd4);
    apb.write(SCRUB_INTERVAL, 32'd8);
    for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
    zero_path = path_header(0, hops);
    start_background();
    wait_cycles(1000);

    // Register and table accesses over APB, in-band reads from the edge
    accesses_on = 1;
    accesses_done = 0;
    fork
      begin
        int unsigned row;
        int unsigned epoch;
        while (accesses_on) begin
          row = $urandom % ROWS_USED;
          epoch = $urandom % 2;
          case ($urandom % 4)
            0: apb.read_expect(ID, ID_VALUE, "upset_groups ID");
            1: apb.read_expect(NONMINIMAL_BIAS, 32'd4, "upset_groups NONMINIMAL_BIAS");
            2: check_row(row, epoch);
            default: write_row(row, epoch, model.half[epoch][row]);
          endcase
          if (($urandom % 3) == 0)
            inband_request(1 + $urandom % LINKS, $urandom % NUM_VCS, zero_path, MSG_OP_READ, ID,
                           0, 1 + $urandom % LINKS, ID_VALUE, MSG_STATUS_DONE);
          wait_cycles(10 + $urandom % 40);
        end
        accesses_done = 1;
      end
    join_none

    // One flip in four is held for two to four cycles
    for (int g = 0; g < GROUPS; g++) flips[g] = 0;
    held = 0;
    total = 0;
    for (int n = 0; n < FLIPS; n++) begin
      int unsigned g;
      int unsigned hold;
      @(negedge clk);
      g = $urandom % GROUPS;
      hold = (g < 24 && ($urandom % 4) == 0) ? 2 + $urandom % 3 : 1;
      flips[g]++;
      total += hold;
      if (hold > 1) held++;
      case (g)
        0: `HMK_HOLD_COPY(dut.g_group[0].g_member[1].u_route.g_vc[0].u_state, hold)
        1: `HMK_HOLD_COPY(dut.g_group[0].g_member[2].u_route.g_vc[1].u_state, hold)
        2: `HMK_HOLD_COPY(dut.g_group[0].g_member[3].u_route.g_vc[2].u_state, hold)
        3: `HMK_HOLD_COPY(dut.g_group[0].g_member[4].u_route.g_vc[3].u_state, hold)
        4: `HMK_HOLD_COPY(dut.g_group[0].g_member[0].u_route.g_vc[0].u_state, hold)
        5: `HMK_HOLD_COPY(dut.g_group[0].g_member[5].u_route.u_backlog, hold)
        6: `HMK_HOLD_COPY(dut.g_group[0].g_member[6].u_route.u_events, hold)
        7: `HMK_HOLD_COPY(dut.g_group[0].u_table.u_control, hold)
        8: `HMK_HOLD_COPY(dut.g_group[0].u_table.u_events, hold)
        9: `HMK_HOLD_COPY(dut.g_group[0].u_table.g_bank[0].u_state, hold)
        10: `HMK_HOLD_COPY(dut.g_group[0].u_table.g_bank[1].u_state, hold)
        11: `HMK_HOLD_COPY(dut.u_fault.u_live, hold)
        12: `HMK_HOLD_COPY(dut.u_fault.u_vc0, hold)
        13: `HMK_HOLD_COPY(dut.u_fault.u_timeout.u_shared, hold)
        14: `HMK_HOLD_COPY(dut.u_fault.u_timeout.g_port[2].u_timer, hold)
        15: `HMK_HOLD_COPY(dut.u_fault.u_timeout.g_port[7].u_timer, hold)
        16: `HMK_HOLD_COPY(dut.u_mgmt.u_engine.u_apb, hold)
        17: `HMK_HOLD_COPY(dut.u_mgmt.u_engine.u_pipeline, hold)
        18: `HMK_HOLD_COPY(dut.u_mgmt.u_regs.u_registers, hold)
        19: `HMK_HOLD_COPY(dut.u_mgmt.u_inband.u_state, hold)
        20: `HMK_HOLD_COPY(dut.u_mgmt.u_table.u_sequencer, hold)
        21: `HMK_HOLD_COPY(dut.u_mgmt.u_counters.u_events, hold)
        22: `HMK_HOLD_COPY(dut.u_mgmt.u_counters.g_epoch[0].g_counter[0].u_counter, hold)
        23: `HMK_HOLD_COPY(dut.u_mgmt.u_counters.g_epoch[1].g_counter[0].u_counter, hold)
        24: `HMK_FLIP_CODED(dut.u_mgmt.u_counters.g_port[2].g_word[20].g_counter.u_counter)
        default: `HMK_FLIP_CODED(dut.u_mgmt.u_counters.g_port[5].g_word[28].g_counter.u_counter)
      endcase
      wait_cycles(20 + $urandom % 20);
    end
    accesses_on = 0;
    while (!accesses_done) @(posedge clk);
    traffic_on = 0;
    drain("upset_groups");
    check_delivery("upset_groups", lost_total);
    if (lost_total != 0) fail($sformatf("upset_groups: %0d packets lost", lost_total));

    apb.read(VOTE_CORRECTED, value);
    $display("SUMMARY upset_groups: %0d copy flips in route, %0d in table, %0d in timers and live state, %0d in management, %0d in coded counters, %0d of them held, %0d cycles with a wrong copy; VOTE_CORRECTED %0d",
             flips[0] + flips[1] + flips[2] + flips[3] + flips[4] + flips[5] + flips[6],
             flips[7] + flips[8] + flips[9] + flips[10],
             flips[11] + flips[12] + flips[13] + flips[14] + flips[15],
             flips[16] + flips[17] + flips[18] + flips[19] + flips[20] + flips[21] + flips[22] +
                 flips[23], flips[24] + flips[25], held, total, value);
    if (value != total)
      fail($sformatf("upset_groups: VOTE_CORRECTED %0d for %0d cycles with a wrong copy", value,
                     total));
    for (int p = 1; p < NUM_PORTS; p++)
      apb.read_expect(port_reg(p, IN_ECC_CORRECTED), 0, "upset_groups IN_ECC_CORRECTED");
    check_counters("upset_groups", 1);
    credit_probe(1, 4, "upset_groups");
  endtask

  // One copy flipped in the voted groups of the output queue and the switch
  // core, under traffic. Each cycle with a wrong copy adds exactly one to
  // VOTE_CORRECTED.
  task automatic test_upset_outq();
    localparam int unsigned GROUPS = 24;
    localparam int unsigned FLIPS = 480;
    int unsigned flips[GROUPS];
    int unsigned held;
    int unsigned total;
    logic [31:0] value;

    program_tables();
    apb.write(NONMINIMAL_BIAS, 32'd4);
    start_background();
    wait_cycles(1000);

    // One flip in four is held for two to four cycles
    for (int g = 0; g < GROUPS; g++) flips[g] = 0;
    held = 0;
    total = 0;
    for (int n = 0; n < FLIPS; n++) begin
      int unsigned g;
      int unsigned hold;
      @(negedge clk);
      g = $urandom % GROUPS;
      hold = (($urandom % 4) == 0) ? 2 + $urandom % 3 : 1;
      flips[g]++;
      total += hold;
      if (hold > 1) held++;
      case (g)
        0: `HMK_HOLD_COPY(dut.g_output[2].u_outq.g_source[0].u_fix, hold)
        1: `HMK_HOLD_COPY(dut.g_output[4].u_outq.g_source[1].u_fix, hold)
        2: `HMK_HOLD_COPY(dut.g_output[2].u_outq.u_lane.u_pointer, hold)
        3: `HMK_HOLD_COPY(dut.g_output[4].u_outq.u_fifo.u_pointer, hold)
        4: `HMK_HOLD_COPY(dut.g_output[2].u_outq.u_lane.g_tag[0].u_tag, hold)
        5: `HMK_HOLD_COPY(dut.g_output[4].u_outq.u_lane.g_tag[3].u_tag, hold)
        6: `HMK_HOLD_COPY(dut.g_output[2].u_outq.u_fifo.g_tag[1].u_tag, hold)
        7: `HMK_HOLD_COPY(dut.g_output[4].u_outq.u_fifo.g_tag[6].u_tag, hold)
        8: `HMK_HOLD_COPY(dut.g_output[2].u_outq.u_pulse, hold)
        9: `HMK_HOLD_COPY(dut.g_output[4].u_outq.u_over, hold)
        10: `HMK_HOLD_COPY(dut.g_output[2].u_outq.u_available, hold)
        11: `HMK_HOLD_COPY(dut.g_output[4].u_outq.u_events, hold)
        12: `HMK_HOLD_COPY(dut.g_output[2].u_outq.u_check_state, hold)
        13: `HMK_HOLD_COPY(dut.g_output[4].u_outq.u_send_state, hold)
        14: `HMK_HOLD_COPY(dut.g_output[6].u_outq.u_mirror, hold)
        15: `HMK_HOLD_COPY(dut.g_switch.u_switch.g_vcalloc[3].u_vcalloc.u_state, hold)
        16: `HMK_HOLD_COPY(dut.g_switch.u_switch.g_vcalloc[3].u_vcalloc.u_grantable, hold)
        17: `HMK_HOLD_COPY(dut.g_switch.u_switch.g_vcalloc[6].u_vcalloc.u_grantable, hold)
        18: `HMK_HOLD_COPY(dut.g_switch.u_switch.u_swalloc.u_pick, hold)
        19: `HMK_HOLD_COPY(dut.g_switch.u_switch.u_swalloc.g_record[1].u_record, hold)
        20: `HMK_HOLD_COPY(dut.g_switch.u_switch.u_swalloc.g_record[6].u_record, hold)
        21: `HMK_HOLD_COPY(dut.g_switch.u_switch.u_xbar.u_valid, hold)
        22: `HMK_HOLD_COPY(dut.g_output[6].u_outq.u_fifo.u_pointer, hold)
        default: `HMK_HOLD_COPY(dut.g_output[6].u_outq.u_pulse, hold)
      endcase
      wait_cycles(20 + $urandom % 20);
    end
    traffic_on = 0;
    drain("upset_outq");
    check_delivery("upset_outq", lost_total);
    if (lost_total != 0) fail($sformatf("upset_outq: %0d packets lost", lost_total));

    apb.read(VOTE_CORRECTED, value);
    $display("SUMMARY upset_outq: %0d copy flips in output queues, %0d in the switch core, %0d of them held, %0d cycles with a wrong copy; VOTE_CORRECTED %0d",
             flips[0] + flips[1] + flips[2] + flips[3] + flips[4] + flips[5] + flips[6] + flips[7] +
                 flips[8] + flips[9] + flips[10] + flips[11] + flips[12] + flips[13] + flips[14] +
                 flips[22] + flips[23],
             flips[15] + flips[16] + flips[17] + flips[18] + flips[19] + flips[20] + flips[21],
             held, total, value);
    if (value != total)
      fail($sformatf("upset_outq: VOTE_CORRECTED %0d for %0d cycles with a wrong copy", value,
                     total));
    for (int p = 1; p < NUM_PORTS; p++)
      apb.read_expect(port_reg(p, IN_ECC_CORRECTED), 0, "upset_outq IN_ECC_CORRECTED");
    check_counters("upset_outq", 1);
    credit_probe(1, 4, "upset_outq");
    credit_probe(3, 2, "upset_outq second");
  endtask

  `undef HMK_FLIP_COPY
  `undef HMK_FLIP_CODED
  `undef HMK_HOLD_COPY

  // ---------------------------------------------------------------------------
  // Use case 6: link errors
  // ---------------------------------------------------------------------------

  // Bit errors in both directions of every link, at a rate given per 1e9 bits
  task automatic ber_stress(input string label, input int unsigned flips_per_billion,
                            input int unsigned packets);
    int unsigned crc_errors;
    int unsigned flips;
    int unsigned credit_flips;
    int unsigned credit_failures;
    int unsigned expected;
    int unsigned slack;
    int unsigned round_trip;
    int unsigned repeats;
    logic [31:0] value;

    program_tables();
    rx_model_on = 1;
    for (int p = 1; p < NUM_PORTS; p++)
      for (int d = 0; d < 2; d++) serdes_flip_per_billion[d][p] = flips_per_billion;
    $display("FIGURE small_%s_bit_error_rate %0.2e", label, real'(flips_per_billion) / 1.0e9);
    $display("FIGURE small_%s_word_error_rate %0.6f", label,
             real'(flips_per_billion) * LINK_W / 1.0e9);
    traffic_on = 1;
    generators_done = 0;
    fork
      run_backpressure(1000000, 30);
    join_none
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        run_traffic(source, packets, MIX_BOTH, 0, 64, 12);
      join_none
    end
    wait_traffic();
    drain(label);
    for (int p = 1; p < NUM_PORTS; p++)
      for (int d = 0; d < 2; d++) serdes_flip_per_billion[d][p] = 0;
    wait_cycles(300);
    check_delivery(label, lost_total);
    if (lost_total != 0) fail($sformatf("%s: %0d packets lost", label, lost_total));

    crc_errors = 0;
    flips = 0;
    credit_flips = 0;
    credit_failures = 0;
    expected = 0;
    slack = 0;
    round_trip = 0;
    repeats = 0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      apb.read(port_reg(p, LINK_CRC_ERROR), value);
      repeats += rx_init_repeats[p];
      crc_errors += value;
      flips += serdes_flips[0][p];
      credit_flips += serdes_credit_flips[0][p] + serdes_credit_flips[1][p];
      credit_failures += rx_credit_failures[p];
      expected += rx_failures[p];
      slack += rx_discard_bad[p];
      if (rx_round_trip_max[p] > round_trip) round_trip = rx_round_trip_max[p];
      if (value < rx_failures[p] || value > rx_failures[p] + rx_discard_bad[p])
        fail($sformatf("%s: LINK_CRC_ERROR[%0d] %0d, receive model found %0d (+%0d while discarding)",
                       label, p, value, rx_failures[p], rx_discard_bad[p]));
    end
    $display("SUMMARY %s: %0d words corrupted toward the router, %0d failed checks in the model, %0d counted, %0d repeated INIT_ACKs passed over",
             label, flips, expected, crc_errors, repeats);
    $display("FIGURE small_%s_failure_to_replay_max_cycles %0d", label, round_trip);
    $display("FIGURE small_%s_credit_words_corrupted %0d", label, credit_flips);
    $display("FIGURE small_%s_credit_word_check_failures %0d", label, credit_failures);
    if (expected == 0) fail({label, ": no check failed, the error rate did not bite"});
    if (credit_failures == 0) fail({label, ": no check failed on a word carrying a credit"});
    check_counters(label, 1);
    credit_probe(2, 5, label);
    credit_probe(6, 1, {label, " second"});
  endtask

  // VC0 tails at a bit error rate of 1e-6, bounded by one replay round trip
  task automatic test_ber_vc0_bound();
    int unsigned round_trip;
    int unsigned flips;
    for (int p = 1; p < NUM_PORTS; p++)
      for (int d = 0; d < 2; d++) serdes_flip_per_billion[d][p] = 1000;
    round_trip = 0;
    for (int p = 1; p < NUM_PORTS; p++)
    if (RTT_FIXED + serdes_latency[0][p] + serdes_latency[1][p] > round_trip)
      round_trip = RTT_FIXED + serdes_latency[0][p] + serdes_latency[1][p];
    $display("FIGURE small_replay_round_trip_bound_cycles %0d", round_trip);
    vc0_under_bulk("ber_vc0_bound", 12000, "small_vc0_tail_ber_1e6_rtt",
                   VC0_TAIL_LIMIT + round_trip);
    flips = 0;
    for (int p = 1; p < NUM_PORTS; p++) flips += serdes_flips[0][p] + serdes_flips[1][p];
    $display("SUMMARY ber_vc0_bound: %0d words corrupted on the links", flips);
    if (flips == 0) fail("ber_vc0_bound: no word corrupted, the error rate did not bite");
    check_counters("ber_vc0_bound", 0);
  endtask

  // A CRC failure on words that carry a credit, in each direction
  link_word_t forced_word;
  logic       forced_valid;

  task automatic test_crc_credit();
    localparam int unsigned PORT = 3;
    localparam int unsigned HITS = 12;
    int unsigned hits_in;
    int unsigned hits_out;
    link_word_t  word;

    program_tables();
    start_background();
    wait_cycles(800);
    hits_in  = 0;
    hits_out = 0;
    while ((hits_in < HITS || hits_out < HITS) && cycle < 200000) begin
      @(negedge clk);
      word = gen_link[PORT].router_rx_word;
      if (hits_in < HITS && gen_link[PORT].router_rx_valid && word.credit_valid &&
          word.kind <= KIND_ERROR) begin
        forced_word = word;
        forced_word.crc = ~word.crc;
        force gen_link[PORT].router_rx_word = forced_word;
        @(negedge clk);
        release gen_link[PORT].router_rx_word;
        hits_in++;
        wait_cycles(300);
        continue;
      end
      word = gen_link[PORT].endpoint_rx_word;
      if (hits_out < HITS && gen_link[PORT].endpoint_rx_valid && word.credit_valid &&
          word.kind <= KIND_ERROR) begin
        forced_word = word;
        forced_word.crc = ~word.crc;
        force gen_link[PORT].endpoint_rx_word = forced_word;
        @(negedge clk);
        release gen_link[PORT].endpoint_rx_word;
        hits_out++;
        wait_cycles(300);
      end
    end
    if (hits_in < HITS || hits_out < HITS)
      fail($sformatf("crc_credit: only %0d and %0d credit words hit", hits_in, hits_out));
    traffic_on = 0;
    drain("crc_credit");
    check_delivery("crc_credit", lost_total);
    if (lost_total != 0) fail($sformatf("crc_credit: %0d packets lost", lost_total));
    apb.read_expect(port_reg(PORT, LINK_CRC_ERROR), HITS, "LINK_CRC_ERROR");
    check_counters("crc_credit", 1);
    credit_probe(1, PORT, "crc_credit");
    credit_probe(PORT, 1, "crc_credit reverse");
  endtask

  // ---------------------------------------------------------------------------
  // Retrain cases at the top level
  // ---------------------------------------------------------------------------

  // R1: the router restarts while the endpoint buffer holds its flits, then
  // the endpoint restarts while the router buffer holds the endpoint flits
  task automatic test_retrain_held();
    localparam int unsigned PORT = 3;
    localparam int unsigned SINK = 4;
    int unsigned held;
    logic [31:0] value;

    program_tables();
    credit_freeze[PORT][VC_ADAPTIVE_A] = 1;
    for (int n = 0; n < 25; n++) send(make_packet(1, VC_ADAPTIVE_A, hop_to(PORT), 6));
    wait_cycles(800);
    held = endpoint_buffered[PORT][VC_ADAPTIVE_A];
    note($sformatf("retrain_held: endpoint %0d holds %0d VC2 flits", PORT, held));
    if (held != 150) fail($sformatf("retrain_held: endpoint holds %0d flits, expected 150", held));

    // Router side loses state with every word acknowledged, so nothing may be
    // lost, and more VC2 traffic must stop at the credit rule
    apb.write(port_reg(PORT, PORT_CTRL), PORT_CTRL_RESTART);
    wait_port_live(PORT, "retrain_held router restart");
    for (int n = 0; n < 80; n++) send(make_packet(1, VC_ADAPTIVE_A, hop_to(PORT), 6));
    wait_cycles(1500);
    held = endpoint_buffered[PORT][VC_ADAPTIVE_A];
    $display("SUMMARY retrain_held: after the router restart the endpoint holds %0d VC2 flits",
             held);
    if (held != VC_RESERVED + SHARED_POOL)
      fail($sformatf("retrain_held: endpoint holds %0d flits after the restart, expected %0d",
                     held, VC_RESERVED + SHARED_POOL));
    credit_freeze[PORT][VC_ADAPTIVE_A] = 0;
    drain("retrain_held router side");
    check_delivery("retrain_held router side", lost_total);
    if (lost_total != 0)
      fail($sformatf("retrain_held: %0d packets lost in the router restart", lost_total));

    // Endpoint side loses state while the router buffer holds its flits
    credit_freeze[SINK][VC_ADAPTIVE_A] = 1;
    for (int n = 0; n < 120; n++) send(make_packet(PORT, VC_ADAPTIVE_A, hop_to(SINK), 6));
    wait_cycles(1500);
    risk_port = PORT;
    scoreboard.mark_at_risk(PORT);
    endpoint_restart[PORT] = 1;
    wait_cycles(RESTART_CYCLES);
    endpoint_restart[PORT] = 0;
    wait_links_up("retrain_held endpoint restart");
    for (int n = 0; n < 80; n++) send(make_packet(PORT, VC_ADAPTIVE_A, hop_to(SINK), 6));
    wait_cycles(1500);
    credit_freeze[SINK][VC_ADAPTIVE_A] = 0;
    recovered_cycle = cycle;
    risk_port = -2;
    drain("retrain_held");
    check_delivery("retrain_held", lost_total);
    apb.read_expect(port_reg(PORT, IN_CREDIT_VIOLATION), 0, "IN_CREDIT_VIOLATION");
    credit_probe(1, PORT, "retrain_held");
    credit_probe(PORT, SINK, "retrain_held reverse");
  endtask

  // R2: drops shorter than the death time lose and repeat nothing
  task automatic drop_exactly_once(input string label, input int unsigned cut_cycles);
    localparam int unsigned PORT = 4;
    int unsigned acks_dropped;

    program_tables();
    start_background();
    wait_cycles(1000);

    // Both directions cut with words unacknowledged
    serdes_cut[0][PORT] = 1;
    serdes_cut[1][PORT] = 1;
    wait_cycles(cut_cycles);
    serdes_cut[0][PORT] = 0;
    serdes_cut[1][PORT] = 0;
    wait_cycles(1000);

    // One data word lost toward the router, then one toward the endpoint
    serdes_drop_words[0][PORT] = 1;
    wait_cycles(500);
    serdes_drop_words[1][PORT] = 1;
    wait_cycles(500);

    // ACKs lost toward the router
    acks_dropped = 0;
    while (acks_dropped < 4 && cycle < 200000) begin
      link_word_t word;
      ctrl_msg_t  message;
      @(negedge clk);
      word = gen_link[PORT].router_rx_word;
      message = word.payload;
      if (gen_link[PORT].router_rx_valid && word.kind == KIND_CONTROL &&
          message.ctype == CTRL_ACK) begin
        forced_valid = 1'b0;
        force gen_link[PORT].router_rx_valid = forced_valid;
        @(negedge clk);
        release gen_link[PORT].router_rx_valid;
        acks_dropped++;
        wait_cycles(200);
      end
    end
    wait_cycles(500);
    stop_traffic();
    drain(label);
    check_delivery(label, lost_total);
    if (lost_total != 0) fail($sformatf("%s: %0d packets lost", label, lost_total));
    apb.read_expect(port_reg(PORT, LINK_DEATH), 0, "LINK_DEATH");
    check_counters(label, 1);
    credit_probe(1, PORT, label);
  endtask

  // R3: the endpoint restarts while the router expects sequence 0 from it,
  // and the answer to its INIT is lost once
  task automatic test_peer_restart();
    localparam int unsigned PORT = 6;
    logic            [31:0] value;
    int unsigned            retrains;
    int unsigned            dropped;
    longint unsigned        start;

    program_tables();
    apb.read(port_reg(PORT, LINK_RETRAIN), value);
    retrains = value;
    endpoint_restart[PORT] = 1;
    wait_cycles(RESTART_CYCLES);
    endpoint_restart[PORT] = 0;
    wait_cycles(100);
    wait_links_up("peer_restart idle");
    apb.read_expect(port_reg(PORT, LINK_RETRAIN), retrains + 1,
                    "LINK_RETRAIN after an idle peer restart");

    start_background();
    wait_cycles(1000);
    arm_tracker(PORT);
    risk_port = PORT;
    scoreboard.mark_at_risk(PORT);
    endpoint_restart[PORT] = 1;
    wait_cycles(RESTART_CYCLES);
    endpoint_restart[PORT] = 0;

    // Lose the first INIT_ACK of the router
    dropped = 0;
    start = cycle;
    while (dropped == 0 && cycle < start + 2000) begin
      link_word_t word;
      ctrl_msg_t  message;
      @(negedge clk);
      word = gen_link[PORT].endpoint_rx_word;
      message = word.payload;
      if (gen_link[PORT].endpoint_rx_valid && word.kind == KIND_CONTROL &&
          message.ctype == CTRL_INIT_ACK) begin
        forced_valid = 1'b0;
        force gen_link[PORT].endpoint_rx_valid = forced_valid;
        @(negedge clk);
        release gen_link[PORT].endpoint_rx_valid;
        dropped = 1;
      end
    end
    if (dropped == 0) fail("peer_restart: no INIT_ACK seen");
    wait_links_up("peer_restart");
    $display("FIGURE small_peer_restart_bring_up_cycles %0d", cycle - start);
    recovered_cycle = cycle;
    risk_port = -2;
    wait_cycles(1000);
    stop_traffic();
    drain("peer_restart");
    check_delivery("peer_restart", lost_total);
    apb.read_expect(port_reg(PORT, LINK_RETRAIN), retrains + 2, "LINK_RETRAIN");
    apb.read_expect(port_reg(PORT, LINK_DEATH), 0, "LINK_DEATH");
    death_ledger("peer_restart", PORT, 1, 1);
    credit_probe(1, PORT, "peer_restart");
  endtask

  // ---------------------------------------------------------------------------
  // VC0 above the link rate of one output
  // ---------------------------------------------------------------------------

  bit flood_on;
  bit flood_bulk_on;
  bit flood_bulk_at_risk;

  task automatic flood_stream(input int unsigned source, input int unsigned vc,
                              input int unsigned row, input int unsigned gap);
    hmk_top_packet packet;
    while (vc == VC_CONTROL ? flood_on : flood_bulk_on) begin
      wait_cycles(gap / 2 + $urandom % gap);
      if (!(vc == VC_CONTROL ? flood_on : flood_bulk_on)) break;
      packet = make_packet(source, vc, logical_header(0, 0, 12'(row), 16'($urandom)),
                           random_length());
      send(packet);
      if (vc != VC_CONTROL && flood_bulk_at_risk) packet.at_risk = 1;
    end
  endtask

  // Heads, tails, bulk credit returns and each rise of IN_TRUNCATION at one
  // input, while bulk runs
  task automatic truncation_trace(input int unsigned port);
    logic [31:0] last;
    logic [31:0] value;
    last = '0;
    fork
      while (flood_bulk_on) begin
        link_word_t word;
        @(posedge clk);
        word = link_rx_word[port];
        if (link_rx_valid[port] && (word.kind == KIND_TAIL || word.kind == KIND_SINGLE ||
                                    word.kind == KIND_HEAD))
          note($sformatf("truncation trace: input %0d %s of %08h vc %0d", port, word.kind.name(),
                         word.kind == KIND_TAIL ? word.payload[63:32] : word.payload[31:0],
                         word.vc));
        word = link_tx_word[port];
        if (link_tx_valid[port] && word.kind != KIND_CONTROL && word.credit_valid &&
            word.credit_vc != VC_W'(VC_CONTROL))
          note($sformatf("truncation trace: input %0d credit vc %0d", port, word.credit_vc));
      end
    join_none
    while (flood_bulk_on) begin
      apb.read(port_reg(port, IN_TRUNCATION), value);
      if (value != last) note($sformatf("truncation trace: input %0d IN_TRUNCATION %0d", port, value));
      last = value;
    end
  endtask

  function automatic int unsigned vc0_outstanding();
    int unsigned count;
    count = 0;
    foreach (scoreboard.sent[i])
    if (scoreboard.sent[i].vc == VC_CONTROL && scoreboard.sent[i].delivered == 0 &&
        !scoreboard.sent[i].truncated)
      count++;
    return count;
  endfunction

  // Cut packets and IN_TRUNCATION per input, and the bulk packets that
  // arrived whole after a wait longer than the packet timer
  task automatic flood_ledger();
    logic [31:0] value;
    for (int p = 1; p < NUM_PORTS; p++) begin
      int unsigned cut;
      cut = 0;
      foreach (scoreboard.sent[i])
      if (scoreboard.sent[i].source == p && scoreboard.sent[i].vc != VC_CONTROL &&
          (scoreboard.sent[i].truncated || scoreboard.sent[i].delivered == 0))
        cut++;
      apb.read(port_reg(p, IN_TRUNCATION), value);
      note($sformatf("vc0_oversubscribed: input %0d, %0d packets cut, IN_TRUNCATION %0d", p, cut,
                     value));
    end
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.vc == VC_CONTROL) continue;
      if (packet.delivered == 0 || packet.truncated)
        note($sformatf("vc0_oversubscribed: cut %s on rx pins %0d, head out %0d, %0d flits out",
                       packet.describe(), packet.rx_pin_cycle, packet.tx_head_cycle,
                       packet.truncated ? packet.cut_index : 0));
      else if (packet.tx_tail_cycle - packet.rx_pin_cycle > TIMEOUT_CYCLES)
        note($sformatf("vc0_oversubscribed: %s on rx pins %0d, head out %0d, tail out %0d",
                       packet.describe(), packet.rx_pin_cycle, packet.tx_head_cycle,
                       packet.tx_tail_cycle));
    end
  endtask

  // Every input sends VC0 of one row to port 3 at 1.2 flits per cycle, above
  // the link rate of 0.968, while VC1 and VC3 of the row are committed to the
  // same port. Strict VC0 priority may starve the bulk heads until their
  // timers cut them. VC0 must arrive whole and in order, and each bulk packet
  // arrives once or is cut and counted. After the flood stops, bulk must flow
  // again with no loss.
  task automatic test_vc0_oversubscribed();
    localparam int unsigned ROW = 90;
    localparam int unsigned TARGET = 3;
    localparam int unsigned VC0_GAP = 60;
    localparam int unsigned BULK_GAP = 400;
    localparam int unsigned FLOOD_CYCLES = 6000;
    localparam int unsigned RAMP_CYCLES = 1000;
    localparam int unsigned SETTLE_LIMIT = 20000;
    localparam int unsigned RESUME_CYCLES = 3000;
    localparam int unsigned FULL_PERCENT = 90;
    route_entry_t           entry;
    longint unsigned        start;
    longint unsigned        stopped;
    longint unsigned        settled;
    int unsigned            truncations_before;
    int unsigned            truncations;
    int unsigned            error_ends_before;
    int unsigned            error_ends;
    int unsigned            vc0_flits;
    int unsigned            cut_marked;
    int unsigned            cut_unseen;
    int unsigned            bulk_after;
    int unsigned            bulk_resumed;
    int unsigned            trace_port;
    logic            [31:0] value;
    logic            [15:0] allowed      [$];

    // Row 90 sends every VC to port 3 only
    simple_tables();
    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(TARGET);
    entry.escape_port = PORT_W'(TARGET);
    entry.minimal[TARGET] = 1'b1;
    write_row(ROW, 0, entry);
    write_row(ROW, 1, entry);
    read_sum(IN_TRUNCATION, -1, truncations_before);
    read_sum(OUT_ERROR_END, -1, error_ends_before);

    // Flood
    //
    // Seven VC0 streams of 10.2 flits per 59.5 cycles offer 1.2 flits per
    // cycle, and the bulk streams 0.36 more.
    flood_on = 1;
    flood_bulk_on = 1;
    flood_bulk_at_risk = 1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        flood_stream(source, VC_CONTROL, ROW, VC0_GAP);
        flood_stream(source, VC_ESCAPE, ROW, BULK_GAP);
        flood_stream(source, VC_ADAPTIVE_B, ROW, BULK_GAP);
      join_none
    end
    start = cycle;
    if ($value$plusargs("truncation_trace=%d", trace_port))
      fork
        truncation_trace(trace_port);
      join_none
    wait_cycles(FLOOD_CYCLES);
    flood_on = 0;
    stopped = cycle;

    // VC0 backlog clears
    settled = NO_CYCLE;
    while (settled == NO_CYCLE && cycle < stopped + SETTLE_LIMIT) begin
      @(posedge clk);
      if (vc0_outstanding() == 0) settled = cycle;
    end
    if (settled == NO_CYCLE) begin
      fail($sformatf("vc0_oversubscribed: %0d VC0 packets still outstanding %0d cycles after the flood",
                     vc0_outstanding(), SETTLE_LIMIT));
      flood_bulk_on = 0;
      drain("vc0_oversubscribed");
      return;
    end
    $display("FIGURE small_vc0_oversubscribed_stop_to_vc0_clear_cycles %0d", settled - stopped);

    // Bulk alone, no loss allowed
    flood_bulk_at_risk = 0;
    wait_cycles(RESUME_CYCLES);
    flood_bulk_on = 0;
    drain("vc0_oversubscribed");
    check_delivery("vc0_oversubscribed", lost_total);
    check_vc0_order("vc0_oversubscribed");

    // Port 3 full of VC0 during the flood
    vc0_flits = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.vc != VC_CONTROL || packet.delivered != 1 || packet.out_port != TARGET) continue;
      if (packet.tx_head_cycle >= start + RAMP_CYCLES && packet.tx_head_cycle < stopped)
        vc0_flits += packet.length();
    end
    $display("FIGURE small_vc0_oversubscribed_port3_vc0_percent %0d",
             vc0_flits * 100 / (stopped - start - RAMP_CYCLES));
    if (vc0_flits * 100 < FULL_PERCENT * (stopped - start - RAMP_CYCLES))
      fail($sformatf("vc0_oversubscribed: port %0d sent %0d VC0 flits in %0d cycles of flood, not full",
                     TARGET, vc0_flits, stopped - start - RAMP_CYCLES));

    // Bulk ledger
    cut_marked = 0;
    cut_unseen = 0;
    bulk_after = 0;
    bulk_resumed = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.vc == VC_CONTROL) continue;
      if (packet.truncated) cut_marked++;
      else if (packet.delivered == 0) cut_unseen++;
      if (packet.queued_cycle >= settled) begin
        bulk_after++;
        if (packet.delivered == 1 && packet.out_port == TARGET) bulk_resumed++;
      end
    end
    read_sum(IN_TRUNCATION, -1, truncations);
    read_sum(OUT_ERROR_END, -1, error_ends);
    truncations -= truncations_before;
    error_ends -= error_ends_before;
    $display("SUMMARY vc0_oversubscribed: %0d bulk packets cut with an error end mark, %0d never seen, IN_TRUNCATION %0d, OUT_ERROR_END %0d",
             cut_marked, cut_unseen, truncations, error_ends);
    $display("FIGURE small_vc0_oversubscribed_bulk_cut %0d", cut_marked + cut_unseen);
    $display("FIGURE small_vc0_oversubscribed_bulk_after_flood %0d", bulk_resumed);
    if (cut_marked + cut_unseen != truncations) begin
      fail($sformatf("vc0_oversubscribed: %0d bulk packets cut, IN_TRUNCATION rose by %0d",
                     cut_marked + cut_unseen, truncations));
      flood_ledger();
    end
    if (error_ends != cut_marked)
      fail($sformatf("vc0_oversubscribed: %0d packets ended with an error end mark, OUT_ERROR_END rose by %0d",
                     cut_marked, error_ends));
    if (bulk_after == 0) fail("vc0_oversubscribed: no bulk packet sent after the VC0 backlog cleared");
    if (bulk_resumed != bulk_after)
      fail($sformatf("vc0_oversubscribed: %0d of %0d bulk packets sent after the flood left port %0d",
                     bulk_resumed, bulk_after, TARGET));

    // Counters and interrupt
    apb.read(IRQ_STATUS, value);
    if (value[IRQ_BIT_TRUNCATION] != (truncations != 0))
      fail($sformatf("vc0_oversubscribed: IRQ_STATUS %08h after %0d truncations", value,
                     truncations));
    allowed = {IN_TRUNCATION, OUT_ERROR_END};
    expect_quiet("vc0_oversubscribed", allowed);
    credit_probe(1, TARGET, "vc0_oversubscribed");
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  `HMK_TOP_TEST("top_death_escape", death_escape("death_escape", 0))
  `HMK_TOP_TEST("top_death_escape_return", death_escape("death_escape_return", 1))
  `HMK_TOP_TEST("top_group_death", group_death("group_death", 0))
  `HMK_TOP_TEST("top_group_vc0_order", group_death("group_vc0_order", 1))
  `HMK_TOP_TEST("top_peer_restart", test_peer_restart())
  `HMK_TOP_TEST("top_upset_inbuf", test_upset_inbuf())
  `HMK_TOP_TEST("top_upset_next_double", upset_pointer_double("upset_next_double", 0))
  `HMK_TOP_TEST("top_upset_free_double", upset_pointer_double("upset_free_double", 1))
  `HMK_TOP_TEST("top_upset_table", test_upset_table())
  `HMK_TOP_TEST("top_vc0_oversubscribed", test_vc0_oversubscribed())
  `HMK_TOP_TEST("top_upset_xbar", test_upset_xbar())
  `HMK_TOP_TEST("top_upset_voted", test_upset_voted("upset_voted", 0, 5))
  `HMK_TOP_TEST("top_upset_voted_other", test_upset_voted("upset_voted_other", 6, 14))
  `HMK_TOP_TEST("top_upset_groups", test_upset_groups())
  `HMK_TOP_TEST("top_upset_outq", test_upset_outq())
  `HMK_TOP_TEST("top_ber_stress", ber_stress("ber_stress", 12500, 400))
  `HMK_TOP_TEST("top_ber_stress_1e4", ber_stress("ber_stress_1e4", 100000, 150))
  `HMK_TOP_TEST("top_ber_vc0_bound", test_ber_vc0_bound())
  `HMK_TOP_TEST("top_crc_credit", test_crc_credit())
  `HMK_TOP_TEST("top_retrain_held", test_retrain_held())
  `HMK_TOP_TEST("top_drop_exactly_once", drop_exactly_once("drop_exactly_once", RETRY_CUT_CYCLES))
  `HMK_TOP_TEST("top_drop_short", drop_exactly_once("drop_short", 100))
