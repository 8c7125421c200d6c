// =============================================================================
// hmk_top_counter_tests.svh
// Flit counter, APB reset and link death time tests
// =============================================================================

  localparam int unsigned COUNT_PORT = 1;
  localparam int unsigned COUNT_TARGET = 3;
  localparam int unsigned COUNT_ROW = 40;
  localparam int unsigned INVALID_ROW = 41;
  localparam int unsigned CREDIT_LIMIT = 600;
  localparam int unsigned SHORT_TIMEOUT = 64;
  localparam int unsigned HOLD_CYCLES = 400;

  // ---------------------------------------------------------------------------
  // Flits handed to the link by the endpoint of the counted port
  // ---------------------------------------------------------------------------

  int unsigned count_flits_sent;

  initial count_flits_sent = 0;

  always @(posedge clk)
    if (gen_link[COUNT_PORT].endpoint.tx_flit.valid && gen_link[COUNT_PORT].endpoint.tx_flit.ready)
      count_flits_sent++;

  task automatic read_port(input int unsigned port, input logic [15:0] offset,
                           output logic [31:0] value);
    apb.read(port_reg(port, offset), value);
  endtask

  // Counters of the counted port and the target, in this order
  localparam int unsigned COUNTER_SET = 10;
  localparam logic [15:0] COUNT_OFFSETS[COUNTER_SET] = '{
      IN_FLITS,
      IN_PACKETS,
      DROP_INVALID,
      DROP_NO_PORT,
      IN_TRUNCATION,
      IN_LINK_CLOSE,
      IN_FLUSH,
      IN_PROTOCOL_ERROR,
      DROP_RANGE,
      OUT_ERROR_END
  };

  function automatic string counter_name(input logic [15:0] offset);
    case (offset)
      IN_FLITS: return "IN_FLITS";
      IN_PACKETS: return "IN_PACKETS";
      DROP_INVALID: return "DROP_INVALID";
      DROP_NO_PORT: return "DROP_NO_PORT";
      IN_TRUNCATION: return "IN_TRUNCATION";
      IN_LINK_CLOSE: return "IN_LINK_CLOSE";
      IN_FLUSH: return "IN_FLUSH";
      IN_PROTOCOL_ERROR: return "IN_PROTOCOL_ERROR";
      DROP_RANGE: return "DROP_RANGE";
      OUT_ERROR_END: return "OUT_ERROR_END";
      default: return $sformatf("counter %02h", offset);
    endcase
  endfunction

  task automatic read_counter_set(output logic [31:0] values[COUNTER_SET]);
    for (int k = 0; k < COUNTER_SET; k++)
      read_port(COUNT_OFFSETS[k] == OUT_ERROR_END ? COUNT_TARGET : COUNT_PORT, COUNT_OFFSETS[k],
                values[k]);
  endtask

  // Every counter of the set moves by the given step and no other
  task automatic expect_counter_steps(input string label,
                                      input logic [31:0] start_values[COUNTER_SET],
                                      input int unsigned steps[COUNTER_SET]);
    logic [31:0] end_values[COUNTER_SET];
    read_counter_set(end_values);
    for (int k = 0; k < COUNTER_SET; k++)
      if (end_values[k] - start_values[k] != steps[k])
        fail($sformatf(
             "%s: %s of port %0d rose by %0d, expected %0d",
             label,
             counter_name(
                 COUNT_OFFSETS[k]
             ),
             COUNT_OFFSETS[k] == OUT_ERROR_END ? COUNT_TARGET : COUNT_PORT,
             end_values[k] - start_values[k],
             steps[k]
             ));
    $display("SUMMARY in_flits_drop %s: IN_FLITS +%0d, IN_PACKETS +%0d (expected +%0d, +%0d)",
             label, end_values[0] - start_values[0], end_values[1] - start_values[1], steps[0],
             steps[1]);
  endtask

  // Every credit of the counted port is back at its endpoint
  task automatic wait_credits(input string label);
    int unsigned waited;
    bit          owed;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      owed = 0;
      for (int v = 0; v < NUM_VCS; v++) if (endpoint_count[COUNT_PORT][v] != 0) owed = 1;
    end while (owed && waited < CREDIT_LIMIT);
    if (owed)
      fail($sformatf(
           "%s: credits of port %0d not back after %0d cycles (%0d %0d %0d %0d)",
           label,
           COUNT_PORT,
           CREDIT_LIMIT,
           endpoint_count[COUNT_PORT][0],
           endpoint_count[COUNT_PORT][1],
           endpoint_count[COUNT_PORT][2],
           endpoint_count[COUNT_PORT][3]
           ));
  endtask

  // ---------------------------------------------------------------------------
  // IN_FLITS for dropped and cut packets
  // ---------------------------------------------------------------------------

  // One packet from the counted port, then its counters against the bench's
  // own count of the flits its endpoint sent
  task automatic counted_packet(input string label, input hmk_top_packet packet,
                                input int unsigned steps[COUNTER_SET]);
    logic [31:0] start_values[COUNTER_SET];
    int unsigned sent;
    read_counter_set(start_values);
    sent = count_flits_sent;
    send(packet);
    wait_cycles(200);
    wait_credits(label);
    if (count_flits_sent - sent != packet.length())
      fail($sformatf(
           "%s: endpoint sent %0d flits of a %0d-flit packet",
           label,
           count_flits_sent - sent,
           packet.length()
           ));
    steps[0] = count_flits_sent - sent;
    expect_counter_steps(label, start_values, steps);
  endtask

  // A long VC2 packet whose endpoint stops after a few flits
  task automatic start_held_packet(input string label, output hmk_top_packet packet,
                                   output int unsigned sent_before);
    sent_before = count_flits_sent;
    packet = make_packet(COUNT_PORT, VC_ADAPTIVE_A, logical_header(0, 0, 12'(COUNT_ROW), 16'h0),
                         MAX_PACKET_FLITS);
    packet.at_risk = 1;
    send(packet);
    while (count_flits_sent - sent_before < 5) @(negedge clk);
    endpoint_hold[COUNT_PORT][VC_ADAPTIVE_A] = 1;
    wait_cycles(40);
    note($sformatf(
         "%s: endpoint holds %s after %0d flits",
         label,
         packet.describe(),
         count_flits_sent - sent_before
         ));
  endtask

  task automatic test_in_flits_drop();
    route_entry_t         entry;
    int unsigned          hops         [  PATH_HOPS];
    int unsigned          steps        [COUNTER_SET];
    logic          [31:0] start_values [COUNTER_SET];
    hmk_top_packet        packet;
    int unsigned          sent_before;
    int unsigned          total_before;
    logic          [31:0] value;
    logic          [31:0] flits_before;

    // One row to the target on every class, one row with both halves invalid
    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(COUNT_TARGET);
    entry.escape_port = PORT_W'(COUNT_TARGET);
    entry.minimal[COUNT_TARGET] = 1'b1;
    write_row(COUNT_ROW, 0, entry);
    write_row(COUNT_ROW, 1, entry);
    entry.valid = 1'b0;
    write_row(INVALID_ROW, 0, entry);
    write_row(INVALID_ROW, 1, entry);
    wait_cycles(100);
    read_port(COUNT_PORT, IN_FLITS, flits_before);
    total_before = count_flits_sent;

    // Delivered packet
    foreach (steps[k]) steps[k] = 0;
    steps[1] = 1;
    counted_packet("delivered", make_packet(
                   COUNT_PORT, VC_ADAPTIVE_A, logical_header(0, 0, 12'(COUNT_ROW), 16'h0), 6),
                   steps);

    // Table half not valid
    foreach (steps[k]) steps[k] = 0;
    steps[1] = 1;
    steps[2] = 1;
    counted_packet("invalid half", make_packet(
                   COUNT_PORT, VC_ADAPTIVE_A, logical_header(0, 0, 12'(INVALID_ROW), 16'h0), 6),
                   steps);

    // Path packet with hop0 beyond the ports
    for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
    hops[0] = NUM_PORTS;
    foreach (steps[k]) steps[k] = 0;
    steps[1] = 1;
    steps[3] = 1;
    counted_packet("hop0 beyond the ports", make_packet(
                   COUNT_PORT, VC_ADAPTIVE_A, path_header(1, hops), 6), steps);

    // Path packet with count 6
    hops[0] = COUNT_TARGET;
    foreach (steps[k]) steps[k] = 0;
    steps[1] = 1;
    steps[3] = 1;
    counted_packet("path count 6", make_packet(COUNT_PORT, VC_ADAPTIVE_A, path_header(6, hops), 6),
                   steps);

    // Rest of a packet cut by its timer, dropped as it arrives
    apb.write(PACKET_TIMEOUT, SHORT_TIMEOUT);
    read_counter_set(start_values);
    start_held_packet("timer", packet, sent_before);
    wait_cycles(HOLD_CYCLES);
    endpoint_hold[COUNT_PORT][VC_ADAPTIVE_A] = 0;
    wait_cycles(200);
    wait_credits("timer");
    if (count_flits_sent - sent_before != MAX_PACKET_FLITS)
      fail($sformatf(
           "timer: endpoint sent %0d flits of a %0d-flit packet",
           count_flits_sent - sent_before,
           MAX_PACKET_FLITS
           ));
    if (!packet.truncated) fail($sformatf("timer: %s not cut at its output", packet.describe()));
    foreach (steps[k]) steps[k] = 0;
    steps[0] = count_flits_sent - sent_before;
    steps[1] = 1;
    steps[4] = 1;
    steps[9] = 1;
    expect_counter_steps("timer", start_values, steps);
    apb.write(PACKET_TIMEOUT, TIMEOUT_CYCLES);

    // Packet cut by a port restart, once every word sent has been acknowledged
    read_counter_set(start_values);
    start_held_packet("restart", packet, sent_before);
    wait_cycles(200);
    risk_port = COUNT_PORT;
    apb.write(port_reg(COUNT_PORT, PORT_CTRL), PORT_CTRL_RESTART);
    wait_cycles(4 * RESTART_CYCLES);
    wait_links_up("restart");
    wait_port_live(COUNT_PORT, "restart");
    endpoint_hold[COUNT_PORT][VC_ADAPTIVE_A] = 0;
    recovered_cycle = cycle;
    risk_port = -2;
    wait_cycles(300);
    wait_credits("restart");
    if (!packet.truncated) fail($sformatf("restart: %s not cut at its output", packet.describe()));
    foreach (steps[k]) steps[k] = 0;
    steps[0] = count_flits_sent - sent_before;
    steps[1] = 1;
    steps[5] = 1;
    steps[9] = 1;
    expect_counter_steps("restart", start_values, steps);

    // Whole run against the bench's count
    read_port(COUNT_PORT, IN_FLITS, value);
    $display("SUMMARY in_flits_drop: IN_FLITS of port %0d rose by %0d, its endpoint sent %0d flits",
             COUNT_PORT, value - flits_before, count_flits_sent - total_before);
    if (value - flits_before != count_flits_sent - total_before)
      fail($sformatf(
           "in_flits_drop: IN_FLITS rose by %0d for %0d flits sent",
           value - flits_before,
           count_flits_sent - total_before
           ));

    drain("in_flits_drop");
    check_delivery("in_flits_drop", lost_total);
    if (scoreboard.truncated_count != 2)
      fail($sformatf("in_flits_drop: %0d packets cut, expected 2", scoreboard.truncated_count));
  endtask

  // ---------------------------------------------------------------------------
  // APB host that leaves its access when the APB reset pin falls
  // ---------------------------------------------------------------------------

  // The pin falls in cycle phase of the access (0 is the setup cycle), and
  // the host drops PSEL and PENABLE in that cycle. A write accepted in the
  // first access cycle must take effect.
  task automatic apb_leave(input bit write, input logic [15:0] address, input logic [31:0] data,
                           input int unsigned phase, input logic [31:0] expected,
                           input string label);
    longint unsigned        leave;
    longint unsigned        rise;
    logic            [31:0] value;
    bit                     slverr;

    @(negedge clk);
    leave = apb.post_and_leave(write, address, data, phase);
    while (cycle < leave) @(negedge clk);
    rst_apb_n = 1'b0;
    wait_cycles(RESET_CYCLES);
    if (!apb.left || apb.finished)
      fail($sformatf("%s: host left %0d, access finished %0d", label, apb.left, apb.finished));
    rst_apb_n <= 1'b1;
    rise = cycle + 1;

    // Setup phase in the first cycle after the reset ends
    while (cycle < rise) @(posedge clk);
    apb.access(1'b0, address, '0, value, slverr);
    if (apb.last_setup_cycle != rise + 2)
      fail($sformatf("bench: APB setup in cycle %0d, expected %0d", apb.last_setup_cycle, rise + 2
           ));
    if (slverr || value !== expected || apb.last_waits != APB_WAIT_STATES)
      fail($sformatf(
           "%s: first access read %04h = %08h slverr %0d after %0d wait states, expected %08h after %0d",
           label,
           address,
           value,
           slverr,
           apb.last_waits,
           expected,
           APB_WAIT_STATES
           ));
    $display("SUMMARY apb_reset_leave %s: pin fell in cycle %0d of the access, read back %08h",
             label, phase, value);
    wait_cycles(100 + $urandom % 50);
  endtask

  localparam int unsigned LEAVE_PHASES = APB_WAIT_STATES + 2;
  localparam int unsigned LEAVE_TARGETS = 4;
  localparam logic [15:0] LEAVE_WRITTEN[LEAVE_TARGETS] = '{
      ESCAPE_WAIT,
      NONMINIMAL_BIAS,
      SCRUB_INTERVAL,
      MAINT_WAIT
  };
  localparam logic [31:0] LEAVE_RESET_VALUE[LEAVE_TARGETS] = '{32'd64, 32'd8, 32'd1024, 32'd16};

  task automatic test_apb_reset_leave();
    logic        [31:0] current[LEAVE_TARGETS];
    logic        [31:0] data;
    int unsigned        target;

    program_tables();
    for (int t = 0; t < LEAVE_TARGETS; t++) begin
      current[t] = LEAVE_RESET_VALUE[t];
      apb.read_expect(LEAVE_WRITTEN[t], current[t], "reset value");
    end
    start_background();
    wait_cycles(1500);

    // Writes, two registers at each phase
    for (int phase = 0; phase < LEAVE_PHASES; phase++)
      for (int k = 0; k < 2; k++) begin
        target = (2 * phase + k) % LEAVE_TARGETS;
        data   = 32'(20 + 8 * phase + k);
        if (phase >= 2) current[target] = data;
        apb_leave(1'b1, LEAVE_WRITTEN[target], data, phase, current[target], $sformatf(
                  "write %04h = %0d", LEAVE_WRITTEN[target], data));
      end

    // Reads, which must change nothing
    for (int phase = 0; phase < LEAVE_PHASES; phase++) begin
      target = phase % LEAVE_TARGETS;
      apb_leave(1'b0, LEAVE_WRITTEN[target], '0, phase, current[target], $sformatf(
                "read %04h", LEAVE_WRITTEN[target]));
      apb_leave(1'b0, ID, '0, phase, ID_VALUE, "read ID");
    end
    for (int t = 0; t < LEAVE_TARGETS; t++)
      apb.read_expect(LEAVE_WRITTEN[t], current[t], "final value");

    wait_cycles(1500);
    drain("apb_reset_leave");
    check_delivery("apb_reset_leave", lost_total);
    if (lost_total != 0) fail($sformatf("apb_reset_leave: %0d packets lost", lost_total));
    check_counters("apb_reset_leave", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Link death after a given gap between good control words
  // ---------------------------------------------------------------------------

  localparam int unsigned GAP_PORT = 4;
  localparam int unsigned APB_READ_CYCLES = APB_WAIT_STATES + 2;

  link_word_t      gap_peer_word;
  longint unsigned gap_peer_cycle;
  longint unsigned gap_rx_last;
  longint unsigned gap_measure_from;
  longint unsigned gap_measured;

  initial begin
    gap_peer_cycle = NO_CYCLE;
    gap_rx_last = NO_CYCLE;
    gap_measure_from = NO_CYCLE;
    gap_measured = NO_CYCLE;
  end

  // Good for the watchdog: CRC-16 and ctype, whatever the CRC-8 context
  function automatic bit good_control(input link_word_t word);
    ctrl_msg_t message;
    message = word.payload;
    return word.kind == KIND_CONTROL && message.crc16 == crc16(
        word.payload[47:0]
    ) && message.ctype <= CTRL_INIT_ACK;
  endfunction

  // Last good control word of the peer at the serializer input, and at the
  // router receive pins
  always @(posedge clk) begin
    if (gen_link[GAP_PORT].endpoint_tx_valid && good_control(
            gen_link[GAP_PORT].endpoint_tx_word
        )) begin
      gap_peer_word  = gen_link[GAP_PORT].endpoint_tx_word;
      gap_peer_cycle = cycle;
    end
    if (link_rx_valid[GAP_PORT] && good_control(link_rx_word[GAP_PORT])) begin
      if (gap_rx_last == gap_measure_from && gap_measured == NO_CYCLE)
        gap_measured = cycle - gap_rx_last;
      gap_rx_last = cycle;
    end
  end

  // The serializer drops the peer's words after one good control word and
  // puts the peer's latest one on the pins exactly gap cycles later. PORT_STATUS
  // is read back to back, aligned so that one read is accepted in the cycle
  // mask_limit after the last good control word. The link is dead after four
  // silent heartbeat periods and masked 16 cycles later.
  task automatic death_gap_case(input int unsigned gap, input int unsigned period);
    int unsigned            silent_limit;
    int unsigned            mask_limit;
    longint unsigned        entry;
    longint unsigned        last_good;
    longint unsigned        first_accept;
    longint unsigned        accept;
    longint unsigned        dead_at;
    longint unsigned        masked_at;
    longint unsigned        before_dead;
    longint unsigned        before_masked;
    longint unsigned        poll_end;
    int unsigned            latency;
    bit                     fatal;
    bit                     limit_read;
    logic            [31:0] status;
    logic            [31:0] deaths_before;
    logic            [31:0] deaths_after;
    logic            [31:0] retrains_before;
    logic            [31:0] retrains_after;
    string                  label;

    silent_limit = 4 * period;
    mask_limit   = silent_limit + 16;
    label        = $sformatf("period %0d gap %0d", period, gap);
    fatal        = gap > silent_limit;
    latency      = serdes_latency[0][GAP_PORT];
    read_port(GAP_PORT, LINK_DEATH, deaths_before);
    read_port(GAP_PORT, LINK_RETRAIN, retrains_before);
    first_init_cycle[GAP_PORT] = NO_CYCLE;
    apb.poll_setup.delete();
    apb.poll_data.delete();

    // Cut in the cycle after a good control word enters the serializer
    do @(negedge clk); while (gap_peer_cycle != cycle - 1);
    serdes_cut[0][GAP_PORT] = 1;
    entry = cycle - 1;
    last_good = entry + latency;

    // Back-to-back reads from a few cycles after the last good word
    first_accept = last_good + mask_limit -
        APB_READ_CYCLES * ((mask_limit - 2 * APB_READ_CYCLES) / APB_READ_CYCLES);
    apb.poll_address = port_reg(GAP_PORT, PORT_STATUS);
    apb.poll_start = first_accept - 1;
    apb.polling = 1;

    while (cycle < last_good + 1) @(negedge clk);
    if (gap_rx_last != last_good)
      fail($sformatf(
           "%s: bench: last good control word at the pins in cycle %0d, expected %0d",
           label,
           gap_rx_last,
           last_good
           ));
    gap_measured = NO_CYCLE;
    gap_measure_from = last_good;

    // The peer's latest word, held back, leaves exactly gap cycles later
    while (cycle < last_good + gap - 2) @(negedge clk);
    inject(GAP_PORT, last_good + gap, gap_peer_word);
    while (cycle < entry + gap + 1) @(negedge clk);
    serdes_cut[0][GAP_PORT] = 0;

    poll_end = last_good + (gap > mask_limit ? gap : mask_limit) + 8 * APB_READ_CYCLES;
    while (cycle < poll_end) @(negedge clk);
    apb.polling = 0;
    wait_cycles(2 * APB_READ_CYCLES);
    if (gap_measured != gap)
      fail($sformatf(
           "%s: bench: next good control word at the pins %0d cycles after the last",
           label,
           gap_measured
           ));

    // The reads: each shows the status of its acceptance cycle
    dead_at = NO_CYCLE;
    masked_at = NO_CYCLE;
    before_dead = last_good;
    before_masked = last_good;
    limit_read = 0;
    foreach (apb.poll_setup[i]) begin
      accept = apb.poll_setup[i] + 1;
      status = apb.poll_data[i];
      if (accept == last_good + mask_limit) begin
        limit_read = 1;
        if (fatal && !status[PORT_STATUS_MASKED])
          fail($sformatf(
               "%s: port %0d not masked %0d cycles after the last good control word, status %08h",
               label,
               GAP_PORT,
               mask_limit,
               status
               ));
      end
      if (status[PORT_STATUS_DEAD] && dead_at == NO_CYCLE) dead_at = accept;
      if (status[PORT_STATUS_MASKED] && masked_at == NO_CYCLE) masked_at = accept;
      if (dead_at == NO_CYCLE) before_dead = accept;
      if (masked_at == NO_CYCLE) before_masked = accept;
      if ((status[PORT_STATUS_DEAD] || status[PORT_STATUS_MASKED]) && accept <= last_good + silent_limit - 1)
        fail($sformatf(
             "%s: status %08h %0d cycles after the last good control word",
             label,
             status,
             accept - last_good
             ));
      if (!fatal && (!status[PORT_STATUS_LIVE] || status[PORT_STATUS_DEAD]))
        fail($sformatf(
             "%s: status %08h %0d cycles after the last good control word",
             label,
             status,
             accept - last_good
             ));
    end
    if (!limit_read || apb.poll_setup.size() < (poll_end - first_accept) / APB_READ_CYCLES)
      fail($sformatf(
           "%s: bench: %0d status reads, the one %0d cycles after the last good word %s",
           label,
           apb.poll_setup.size(),
           mask_limit,
           limit_read ? "made" : "missing"
           ));

    read_port(GAP_PORT, LINK_DEATH, deaths_after);
    read_port(GAP_PORT, LINK_RETRAIN, retrains_after);
    $display(
        "SUMMARY death_gap: period %0d gap %0d (%0d silent cycles), last good control word in cycle %0d, dead seen %s, masked seen %s, first INIT sent %s, LINK_DEATH +%0d",
        period, gap, gap - 1, last_good, dead_at == NO_CYCLE ? "never" : $sformatf
        ("+%0d (after +%0d)", dead_at - last_good, before_dead - last_good),
        masked_at == NO_CYCLE ? "never" : $sformatf("+%0d (after +%0d)", masked_at - last_good,
                                                    before_masked - last_good),
        first_init_cycle[GAP_PORT] == NO_CYCLE ? "never" : $sformatf
        ("+%0d", first_init_cycle[GAP_PORT] - last_good), deaths_after - deaths_before);
    if (fatal) begin
      if (deaths_after - deaths_before != 1)
        fail($sformatf("%s: LINK_DEATH rose by %0d, expected 1", label, deaths_after - deaths_before
             ));
      if (masked_at == NO_CYCLE || masked_at > last_good + mask_limit)
        fail($sformatf(
             "%s: not masked within %0d cycles of the last good control word", label, mask_limit));
    end else begin
      if (deaths_after != deaths_before || retrains_after != retrains_before)
        fail($sformatf(
             "%s: LINK_DEATH rose by %0d and LINK_RETRAIN by %0d, expected 0",
             label,
             deaths_after - deaths_before,
             retrains_after - retrains_before
             ));
      if (first_init_cycle[GAP_PORT] != NO_CYCLE)
        fail($sformatf(
             "%s: router sent INIT %0d cycles after the last good control word",
             label,
             first_init_cycle[GAP_PORT] - last_good
             ));
    end

    // A dead link retrains, and the port is enabled again once it is up
    read_port(GAP_PORT, PORT_STATUS, status);
    if (!status[PORT_STATUS_LIVE]) begin
      int unsigned tries;
      tries = 0;
      while (!status[PORT_STATUS_LINK_UP] && tries < 400) begin
        read_port(GAP_PORT, PORT_STATUS, status);
        tries++;
      end
      apb.write(port_reg(GAP_PORT, PORT_CTRL), PORT_CTRL_REENABLE);
      wait_port_live(GAP_PORT, label);
      gap_port_loop();
    end
    wait_cycles(300);
  endtask

  // One packet each way, so that neither side of the link is still answering
  task automatic gap_port_loop();
    int unsigned hops[PATH_HOPS];
    for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
    hops[0] = GAP_PORT;
    send(make_packet(GAP_PORT, VC_ESCAPE, path_header(1, hops), 4));
    wait_cycles(300);
    if (!endpoint_idle[GAP_PORT]) fail("death_gap: bench: endpoint not idle");
  endtask

  localparam int unsigned GAPS = 6;
  localparam int unsigned GAP_CYCLES[GAPS] = '{248, 255, 256, 257, 258, 264};

  task automatic test_death_gap();
    gap_port_loop();
    for (int k = 0; k < GAPS; k++) death_gap_case(GAP_CYCLES[k], DEFAULT_HEARTBEAT_PERIOD);
    drain("death_gap");
    check_delivery("death_gap", lost_total);
    if (lost_total != 0) fail($sformatf("death_gap: %0d packets lost", lost_total));
  endtask

  `HMK_TOP_TEST("top_in_flits_drop", test_in_flits_drop())
  `HMK_TOP_TEST("top_apb_reset_leave", test_apb_reset_leave())
  `HMK_TOP_TEST("top_death_gap", test_death_gap())
