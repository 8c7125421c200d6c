// =============================================================================
// hmk_top_large_tests.svh
// Top-level tests of the 32-port build
// =============================================================================

  localparam int unsigned LARGE_IDLE_LATENCY_LIMIT = 14;
  localparam int unsigned SUBSWITCH_SIZE = 8;
  localparam int unsigned SUBSWITCH_ROWS = NUM_PORTS / SUBSWITCH_SIZE;
  localparam int unsigned DIRECT_ROW_BASE = 200;
  localparam int unsigned ESCAPE_ROW = 310;
  localparam int unsigned BULK_ROW = 320;
  localparam int unsigned ESCAPE_WAIT_CYCLES = 64;
  localparam int unsigned STREAM_BACKLOG = 24;
  localparam int unsigned SINK_EMPTY_LIMIT = 2000;
  localparam real UNIFORM_LOAD_TARGET = 0.80;
  localparam real STREAM_RATE_TARGET = 0.99;
  localparam int unsigned DEATH_PORT = 13;
  localparam int unsigned DEATH_SOURCE = 26;
  localparam int unsigned DEATH_FILLER = 25;
  localparam int unsigned DEATH_OTHER = 14;
  localparam int unsigned DEATH_SENT_FLITS = 8;
  localparam int unsigned DEATH_DECISION_CYCLES = 4 * int'(DEFAULT_HEARTBEAT_PERIOD);
  localparam int unsigned DEATH_MASK_CYCLES = 16;
  localparam int unsigned DEATH_HOLD_CYCLES = 400;
  localparam int unsigned TIMER_SLACK_CYCLES = 62;
  localparam int unsigned POLL_SLACK_CYCLES = 40;
  localparam int unsigned RETURN_TIMEOUT = 4096;
  localparam int unsigned BULK_SETTLE_CYCLES = 8000;

  // Full-length runs are selected with +full; CI runs the short lengths
  bit full_length;

  function automatic int unsigned length_or_full(input int unsigned short_value,
                                                 input int unsigned full_value);
    return full_length ? full_value : short_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Pin counters
  // ---------------------------------------------------------------------------

  bit          pin_counting;
  int unsigned rx_data_words   [NUM_PORTS];
  int unsigned tx_data_words   [NUM_PORTS];
  int unsigned tx_control_words[NUM_PORTS];

  // Stream into each output, with its switch bubbles
  int unsigned stream_from     [NUM_PORTS];
  int unsigned stream_bubbles  [NUM_PORTS];
  int unsigned stream_backlog  [NUM_PORTS];
  int unsigned stream_deepest  [NUM_PORTS];
  int unsigned stream_handoff  [NUM_PORTS];
  bit          stream_open     [NUM_PORTS];

  function automatic bit is_flit(input link_word_t word);
    return word.kind inside {KIND_BODY, KIND_HEAD, KIND_TAIL, KIND_SINGLE, KIND_ERROR};
  endfunction

  function automatic void clear_pin_counts();
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_data_words[p]    = 0;
      tx_data_words[p]    = 0;
      tx_control_words[p] = 0;
      stream_bubbles[p]   = 0;
      stream_backlog[p]   = 0;
      stream_deepest[p]   = 0;
      stream_handoff[p]   = 0;
      stream_open[p]      = 0;
    end
  endfunction

  // A cycle with no flit and no control word on the output while more than
  // STREAM_BACKLOG flits of its stream are inside the router is a switch bubble.
  // Bubbles between the tail of one packet and the next head are counted apart.
  always @(posedge clk) begin
    link_word_t  word;
    int unsigned in_flight;
    if (pin_counting) begin
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (stream_from[p] == 0) continue;
        in_flight = rx_data_words[stream_from[p]] - tx_data_words[p];
        word = link_tx_word[p];
        if (in_flight > stream_deepest[p]) stream_deepest[p] = in_flight;
        if (in_flight > STREAM_BACKLOG) begin
          stream_backlog[p]++;
          if (!link_tx_valid[p] || !(is_flit(word) || word.kind == KIND_CONTROL)) begin
            if (stream_open[p]) stream_bubbles[p]++;
            else stream_handoff[p]++;
          end
        end
        if (link_tx_valid[p] && word.kind == KIND_HEAD) stream_open[p] = 1;
        else if (link_tx_valid[p] && word.kind inside {KIND_TAIL, KIND_SINGLE, KIND_ERROR})
          stream_open[p] = 0;
      end

      for (int p = 1; p < NUM_PORTS; p++) begin
        word = link_rx_word[p];
        if (link_rx_valid[p] && is_flit(word)) rx_data_words[p]++;
        word = link_tx_word[p];
        if (link_tx_valid[p] && is_flit(word)) tx_data_words[p]++;
        else if (link_tx_valid[p] && word.kind == KIND_CONTROL) tx_control_words[p]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle causes at the column registers
  // ---------------------------------------------------------------------------

  // Each cycle without a flit in the column register of an output is given
  // one cause, checked in this order: no output VC owned, every owned VC
  // without a downstream credit, or the flit not yet there (input, subswitch,
  // handoff or no room in hmk_outq). Inputs count the cycles in which nothing
  // is launched while a head waits for its output VC.
  localparam int unsigned CAUSES = 3;
  localparam int unsigned CAUSE_NO_OWNER = 0;
  localparam int unsigned CAUSE_NO_CREDIT = 1;
  localparam int unsigned CAUSE_UPSTREAM = 2;

  bit          cause_counting;
  int unsigned idle_cause   [NUM_PORTS][CAUSES];
  int unsigned column_flits [NUM_PORTS];
  int unsigned input_va_wait[NUM_PORTS];

  function automatic void clear_causes();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < CAUSES; c++) idle_cause[p][c] = 0;
      column_flits[p]  = 0;
      input_va_wait[p] = 0;
    end
  endfunction

`ifdef HMK_LARGE
  always @(posedge clk) begin
    if (cause_counting) begin
      for (int o = 1; o < NUM_PORTS; o++) begin
        logic credited;
        if (dut.g_switch.u_switch.out_valid[o]) begin
          column_flits[o]++;
          continue;
        end
        credited = 1'b0;
        for (int v = 0; v < NUM_VCS; v++)
          credited |= dut.g_switch.u_switch.va_busy[o][v] && dut.g_switch.u_switch.available[o][v];
        if (dut.g_switch.u_switch.va_busy[o] == '0) idle_cause[o][CAUSE_NO_OWNER]++;
        else if (!credited) idle_cause[o][CAUSE_NO_CREDIT]++;
        else idle_cause[o][CAUSE_UPSTREAM]++;
      end
      for (int p = 1; p < NUM_PORTS; p++) begin
        logic waiting;
        waiting = 1'b0;
        for (int o = 0; o < NUM_PORTS; o++)
          for (int v = 0; v < NUM_VCS; v++)
            waiting |= dut.g_switch.u_switch.va_request[o][p*NUM_VCS+v];
        if (waiting && !dut.g_switch.u_switch.pop[p]) input_va_wait[p]++;
      end
    end
  end
`endif

  task automatic print_causes(input string label, input int unsigned window);
    real   share[CAUSES];
    real   flits;
    real   wait_share;
    string line;
    flits = 0.0;
    wait_share = 0.0;
    for (int c = 0; c < CAUSES; c++) share[c] = 0.0;
    line = "";
    for (int o = 1; o < NUM_PORTS; o++) begin
      flits += real'(column_flits[o]) / window;
      for (int c = 0; c < CAUSES; c++) share[c] += real'(idle_cause[o][c]) / window;
      wait_share += real'(input_va_wait[o]) / window;
      line = {line, $sformatf(" %0d:%0d/%0d/%0d", o, idle_cause[o][CAUSE_NO_OWNER],
                              idle_cause[o][CAUSE_NO_CREDIT], idle_cause[o][CAUSE_UPSTREAM])};
    end
    $display("SUMMARY %s: idle cycles by output (no owner/no credit/upstream):%s", label, line);
    $display("FIGURE %s_column_load_mean %0.3f", label, flits / LINKS);
    $display("FIGURE %s_idle_no_owner_mean %0.3f", label, share[CAUSE_NO_OWNER] / LINKS);
    $display("FIGURE %s_idle_no_credit_mean %0.3f", label, share[CAUSE_NO_CREDIT] / LINKS);
    $display("FIGURE %s_idle_upstream_mean %0.3f", label, share[CAUSE_UPSTREAM] / LINKS);
    $display("FIGURE %s_input_idle_waiting_for_vc_mean %0.3f", label, wait_share / LINKS);
  endtask

  // ---------------------------------------------------------------------------
  // Tables and packets
  // ---------------------------------------------------------------------------

  // Subswitch row of an input, or column of an output
  function automatic int unsigned group_of(input int unsigned port);
    return port / SUBSWITCH_SIZE;
  endfunction

  // Row DIRECT_ROW_BASE + p sends every class to port p only, epoch 0
  task automatic direct_tables();
    route_entry_t entry;
    for (int p = 1; p < NUM_PORTS; p++) begin
      entry = '0;
      entry.valid = 1'b1;
      entry.vc0_port = PORT_W'(p);
      entry.escape_port = PORT_W'(p);
      entry.minimal[p] = 1'b1;
      write_row(DIRECT_ROW_BASE + p, 0, entry);
    end
  endtask

  function automatic logic [31:0] direct_header(input int unsigned port);
    return logical_header(0, 0, 12'(DIRECT_ROW_BASE + port), 16'($urandom));
  endfunction

  function automatic logic [31:0] one_hop(input int unsigned port);
    int unsigned hops[PATH_HOPS];
    for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
    hops[0] = port;
    return path_header(1, hops);
  endfunction

  task automatic wait_delivered(input hmk_top_packet packet, input int unsigned limit,
                                output bit delivered);
    int unsigned waited;
    waited = 0;
    while (packet.delivered == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    delivered = packet.delivered != 0;
  endtask

  task automatic wait_buffered(input int unsigned port, input int unsigned expected[NUM_VCS],
                               input int unsigned limit, input string label);
    int unsigned waited;
    bit          reached;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      reached = 1;
      for (int v = 0; v < NUM_VCS; v++) if (endpoint_buffered[port][v] != expected[v]) reached = 0;
    end while (!reached && waited < limit);
    if (!reached)
      fail($sformatf(
           "%s: endpoint %0d holds %0d %0d %0d %0d flits, expected %0d %0d %0d %0d",
           label,
           port,
           endpoint_buffered[port][0],
           endpoint_buffered[port][1],
           endpoint_buffered[port][2],
           endpoint_buffered[port][3],
           expected[0],
           expected[1],
           expected[2],
           expected[3]
           ));
  endtask

  function automatic int unsigned buffered_total(input int unsigned port);
    int unsigned total;
    total = 0;
    for (int v = 0; v < NUM_VCS; v++) total += endpoint_buffered[port][v];
    return total;
  endfunction

  // A sink returns one credit per cycle, so a port that held a full buffer
  // needs about 500 cycles to empty. The drain of the testbench allows less.
  task automatic wait_sink_empty(input int unsigned port, input string label);
    int unsigned waited;
    waited = 0;
    while (buffered_total(port) != 0 && waited < SINK_EMPTY_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (buffered_total(port) != 0)
      fail($sformatf("%s: endpoint %0d still holds %0d flits after %0d cycles", label, port,
                     buffered_total(port), SINK_EMPTY_LIMIT));
  endtask

  // ---------------------------------------------------------------------------
  // Idle VC0 latency
  // ---------------------------------------------------------------------------

  // Each round shifts every source to a different target, so one round is a
  // permutation. Within a round one source per subswitch row is launched at a
  // time, which keeps every table copy, subswitch and column idle for it.
  task automatic test_large_latency();
    int unsigned   offsets [$];
    hmk_top_packet launched[$];
    int unsigned   histogram[LARGE_IDLE_LATENCY_LIMIT + 2];
    int unsigned   worst;
    int unsigned   samples;
    longint        total_cycles;
    string         worst_pair;

    direct_tables();
    wait_cycles(200);

    if (full_length) for (int k = 0; k < LINKS; k++) offsets.push_back(k);
    else offsets = '{0, 5, 8, 13, 16, 22, 24, 30};

    foreach (offsets[r]) begin
      for (int slot = 0; slot < SUBSWITCH_SIZE; slot++) begin
        for (int row = 0; row < SUBSWITCH_ROWS; row++) begin
          int unsigned   source;
          int unsigned   target;
          hmk_top_packet packet;
          source = row * SUBSWITCH_SIZE + slot;
          if (source == MGMT_PORT) continue;
          target = 1 + (source - 1 + offsets[r]) % LINKS;
          case ((source + r) % 3)
            0: packet = make_packet(source, VC_CONTROL, direct_header(target), 1);
            1: packet = make_packet(source, VC_CONTROL, direct_header(target), 8);
            default: packet = make_packet(source, VC_CONTROL, one_hop(target), 4);
          endcase
          send(packet);
          launched.push_back(packet);
        end
        wait_cycles(40);
      end
    end
    wait_cycles(200);

    foreach (histogram[i]) histogram[i] = 0;
    worst = 0;
    samples = 0;
    total_cycles = 0;
    foreach (launched[i]) begin
      int unsigned latency;
      if (launched[i].rx_pin_cycle == NO_CYCLE || launched[i].tx_head_cycle == NO_CYCLE) begin
        fail($sformatf("large latency: %s not seen on the pins", launched[i].describe()));
        continue;
      end
      latency = int'(launched[i].tx_head_cycle - launched[i].rx_pin_cycle);
      samples++;
      total_cycles += latency;
      histogram[latency > LARGE_IDLE_LATENCY_LIMIT ? LARGE_IDLE_LATENCY_LIMIT + 1 : latency]++;
      if (latency > worst) begin
        worst = latency;
        worst_pair = $sformatf("%0d to %0d", launched[i].source, launched[i].legal_port[0]);
      end
      if (latency > LARGE_IDLE_LATENCY_LIMIT)
        fail($sformatf(
             "large latency: %s head took %0d cycles to port %0d, limit %0d",
             launched[i].describe(),
             latency,
             launched[i].legal_port[0],
             LARGE_IDLE_LATENCY_LIMIT
             ));
    end
    $display("FIGURE large_vc0_idle_latency_pairs %0d", samples);
    $display("FIGURE large_vc0_idle_latency_cycles %0d", worst);
    if (samples != 0)
      $display("FIGURE large_vc0_idle_latency_mean_cycles %0.2f", real'(total_cycles) / samples);
    for (int i = 0; i <= LARGE_IDLE_LATENCY_LIMIT; i++)
    if (histogram[i] != 0) $display("FIGURE large_vc0_idle_latency_histogram_%0d %0d", i, histogram[i]);
    if (histogram[LARGE_IDLE_LATENCY_LIMIT+1] != 0)
      $display("FIGURE large_vc0_idle_latency_histogram_over %0d",
               histogram[LARGE_IDLE_LATENCY_LIMIT+1]);
    $display("SUMMARY large_latency: %0d port pairs, worst %0d cycles (%s)", samples, worst,
             worst_pair);
    drain("large_latency");
    check_delivery("large_latency", lost_total);
    if (lost_total != 0) fail($sformatf("large latency: %0d packets lost", lost_total));
  endtask

  // ---------------------------------------------------------------------------
  // Use case 1: VC0 under full bulk load
  // ---------------------------------------------------------------------------

  task automatic test_large_vc0_load();
    vc0_under_bulk("large_vc0_load", length_or_full(3000, 20000), "large_vc0_tail_under_bulk",
                   VC0_TAIL_LIMIT);
    check_counters("large_vc0_load", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Use case 2: uniform random bulk traffic
  // ---------------------------------------------------------------------------

  task automatic run_uniform(input int unsigned source);
    int unsigned target;
    while (traffic_on) begin
      if (queued_flits(source) < 96) begin
        do target = 1 + $urandom % LINKS; while (target == source);
        send(make_packet(source, VC_ESCAPE + $urandom % 3, direct_header(target),
                         8 + $urandom % 25));
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic test_large_uniform();
    int unsigned window;
    real         load;
    real         lowest;
    real         total;
    int unsigned lowest_port;
    string       line;

    window = length_or_full(3000, 20000);
    direct_tables();
    traffic_on = 1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        run_uniform(source);
      join_none
    end

    // Steady state before the window opens
    wait_cycles(1500);
    clear_pin_counts();
    clear_causes();
    pin_counting = 1;
    cause_counting = 1;
    wait_cycles(window);
    pin_counting = 0;
    cause_counting = 0;
    traffic_on = 0;

    lowest = 2.0;
    lowest_port = 0;
    total = 0.0;
    line = "";
    for (int p = 1; p < NUM_PORTS; p++) begin
      load = real'(tx_data_words[p]) / window;
      total += load;
      line = {line, $sformatf(" %0d:%0.3f", p, load)};
      if (load < lowest) begin
        lowest = load;
        lowest_port = p;
      end
    end
    $display("SUMMARY large_uniform: flits per cycle by output over %0d cycles:%s", window, line);
    line = "";
    for (int p = 1; p < NUM_PORTS; p++)
    line = {line, $sformatf(" %0d:%0.3f", p, real'(rx_data_words[p]) / window)};
    $display("SUMMARY large_uniform: flits per cycle by input:%s", line);
    print_causes("large_uniform", window);
    $display("FIGURE large_uniform_output_load_min %0.3f (port %0d)", lowest, lowest_port);
    $display("FIGURE large_uniform_output_load_mean %0.3f", total / LINKS);

    // The target is the accepted load averaged over the outputs
    if (total / LINKS < UNIFORM_LOAD_TARGET)
      fail($sformatf(
           "large uniform: outputs carried %0.3f flits per cycle on average, lowest %0.3f (port %0d), target %0.2f",
           total / LINKS,
           lowest,
           lowest_port,
           UNIFORM_LOAD_TARGET
           ));

    drain("large_uniform");
    check_delivery("large_uniform", lost_total);
    if (lost_total != 0) fail($sformatf("large uniform: %0d packets lost", lost_total));
  endtask

  // ---------------------------------------------------------------------------
  // All inputs sending VC0 to one output
  // ---------------------------------------------------------------------------

  task automatic test_large_hotspot();
    localparam int unsigned TARGET = 20;
    int unsigned     per_source;
    int unsigned     latencies[$];
    longint unsigned first_head;
    longint unsigned last_tail;
    int unsigned     flits;
    int unsigned     first_id;
    route_entry_t    entry;

    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(TARGET);
    entry.escape_port = PORT_W'(TARGET);
    entry.minimal[TARGET] = 1'b1;
    write_row(100, 0, entry);
    wait_cycles(100);
    per_source = length_or_full(6, 40);

    // Burst with a free-running sink
    for (int n = 0; n < per_source; n++)
      for (int p = 1; p < NUM_PORTS; p++)
        send(make_packet(p, VC_CONTROL, logical_header(0, 0, 12'd100, 16'(n)), 1 + $urandom % 16));
    drain("large_hotspot");
    check_delivery("large_hotspot", lost_total);
    if (lost_total != 0) fail($sformatf("large hotspot: %0d packets lost", lost_total));

    first_head = NO_CYCLE;
    last_tail = 0;
    flits = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.delivered != 1 || packet.tx_tail_cycle == NO_CYCLE) continue;
      latencies.push_back(int'(packet.tx_tail_cycle - packet.rx_pin_cycle));
      if (packet.rx_pin_cycle < first_head) first_head = packet.rx_pin_cycle;
      if (packet.tx_tail_cycle > last_tail) last_tail = packet.tx_tail_cycle;
      flits += packet.length();
      if (packet.out_port != TARGET)
        fail($sformatf("large hotspot: %s left on port %0d", packet.describe(), packet.out_port));
    end
    tail_figures("large_hotspot_burst_vc0_tail", latencies);
    if (last_tail > first_head)
      $display(
          "FIGURE large_hotspot_output_utilization %0.3f",
          real'(flits) / real'(last_tail - first_head)
      );

    // Paced traffic into a sink that withholds VC0 credits
    first_id = next_id;
    credit_hold_percent[TARGET][VC_CONTROL] = 30;
    traffic_on = 1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        for (int n = 0; n < per_source; n++) begin
          wait_cycles(150 + $urandom % 200);
          send(make_packet(source, VC_CONTROL, logical_header(0, 0, 12'd100, 16'(n)), 8));
        end
      join_none
    end
    for (int k = 0; k < per_source / 2; k++) begin
      wait_cycles(200 + $urandom % 200);
      credit_freeze[TARGET][VC_CONTROL] = 1;
      wait_cycles(50 + $urandom % 100);
      credit_freeze[TARGET][VC_CONTROL] = 0;
    end
    wait fork;
    drain("large_hotspot backpressure");
    check_delivery("large_hotspot backpressure", lost_total);
    if (lost_total != 0) fail($sformatf("large hotspot: %0d packets lost", lost_total));
    tail_latencies(VC_CONTROL, 8, first_id, latencies);
    tail_figures("large_hotspot_backpressure_vc0_tail", latencies);
  endtask

  // ---------------------------------------------------------------------------
  // One input VC streaming through each subswitch
  // ---------------------------------------------------------------------------

  task automatic test_large_stream();
    int unsigned source[SUBSWITCH_ROWS];
    int unsigned target[SUBSWITCH_ROWS];
    int unsigned start [SUBSWITCH_ROWS];
    int unsigned window;
    int unsigned flits;
    int unsigned bubbles;
    real         rate;
    real         lowest;
    real         overall;

    window = length_or_full(1000, 6000);
    lowest = 2.0;
    overall = 2.0;
    for (int phase = 0; phase < SUBSWITCH_ROWS; phase++) begin
      for (int p = 0; p < NUM_PORTS; p++) stream_from[p] = 0;
      for (int s = 0; s < SUBSWITCH_ROWS; s++) begin
        source[s] = s * SUBSWITCH_SIZE + 3;
        target[s] = ((s + phase) % SUBSWITCH_ROWS) * SUBSWITCH_SIZE + 5;
        stream_from[target[s]] = source[s];
      end
      clear_pin_counts();
      traffic_on = 1;
      for (int s = 0; s < SUBSWITCH_ROWS; s++) begin
        fork
          automatic int unsigned from = source[s];
          automatic int unsigned to = target[s];
          while (traffic_on) begin
            if (queued_packets(from, VC_ADAPTIVE_A) < 3)
              send(make_packet(from, VC_ADAPTIVE_A, one_hop(to), MAX_PACKET_FLITS));
            else @(posedge clk);
          end
        join_none
      end
      pin_counting = 1;
      wait_cycles(200);
      for (int s = 0; s < SUBSWITCH_ROWS; s++) begin
        stream_bubbles[target[s]] = 0;
        stream_handoff[target[s]] = 0;
        stream_backlog[target[s]] = 0;
        tx_control_words[target[s]] = 0;
      end
      for (int s = 0; s < SUBSWITCH_ROWS; s++) start[s] = tx_data_words[target[s]];
      wait_cycles(window);
      pin_counting = 0;
      traffic_on = 0;

      for (int s = 0; s < SUBSWITCH_ROWS; s++) begin
        int unsigned to;
        to = target[s];
        flits = tx_data_words[to] - start[s];
        bubbles = stream_bubbles[to];
        rate = real'(flits) / real'(flits + bubbles);
        if (real'(flits) / real'(flits + bubbles + stream_handoff[to]) < overall)
          overall = real'(flits) / real'(flits + bubbles + stream_handoff[to]);
        if (rate < lowest) lowest = rate;
        $display(
            "SUMMARY large_stream: port %0d to %0d (subswitch %0d,%0d) %0d flits, %0d control words, %0d bubbles in packets and %0d between packets in %0d backlogged cycles, deepest %0d, rate %0.3f, pin rate %0.3f",
            stream_from[to], to, group_of(stream_from[to]), group_of(to), flits,
            tx_control_words[to], bubbles, stream_handoff[to], stream_backlog[to],
            stream_deepest[to], rate, real'(flits) / window);
        if (rate < STREAM_RATE_TARGET)
          fail($sformatf(
               "large stream: port %0d to %0d streamed %0.3f flits per cycle within packets, target %0.2f",
               stream_from[to],
               to,
               rate,
               STREAM_RATE_TARGET
               ));
      end
      drain($sformatf("large_stream phase %0d", phase));
    end
    for (int p = 0; p < NUM_PORTS; p++) stream_from[p] = 0;
    $display("FIGURE large_stream_rate_in_packet_min %0.3f", lowest);
    $display("FIGURE large_stream_rate_with_handoff_min %0.3f", overall);
    check_delivery("large_stream", lost_total);
    if (lost_total != 0) fail($sformatf("large stream: %0d packets lost", lost_total));
  endtask

  // ---------------------------------------------------------------------------
  // Stuck traffic
  // ---------------------------------------------------------------------------

  // Undelivered packets and the switch state of their input VCs and outputs
  task automatic report_stuck(input string label);
    int unsigned shown;
    bit          port_shown[NUM_PORTS];
    shown = 0;
    foreach (port_shown[p]) port_shown[p] = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.fate != FATE_DELIVER || packet.delivered != 0 || shown >= 16) continue;
      shown++;
      note($sformatf("%s: stuck %s, queued %0d, on rx pins %0d, head out %0d, routes %p", label,
                     packet.describe(), packet.queued_cycle, longint'(packet.rx_pin_cycle),
                     longint'(packet.tx_head_cycle), packet.legal_port));
`ifdef HMK_LARGE
      for (int v = 0; v < NUM_VCS; v++)
        note($sformatf(
             "%s: input %0d vc %0d front %0d kind %0d allocated %0d to port %0d vc %0d, route valid %0d port %0d",
             label, packet.source, v, dut.g_switch.u_switch.front_valid[packet.source][v],
             dut.g_switch.u_switch.front_word[packet.source][v].flit.kind,
             dut.g_switch.u_switch.allocated[packet.source*NUM_VCS+v],
             dut.g_switch.u_switch.allocated_port[packet.source*NUM_VCS+v],
             dut.g_switch.u_switch.allocated_vc[packet.source*NUM_VCS+v],
             dut.g_switch.u_switch.route_valid[packet.source][v],
             dut.g_switch.u_switch.route_port[packet.source][v]));
      foreach (packet.legal_port[k]) begin
        int unsigned o;
        o = packet.legal_port[k];
        if (port_shown[o]) continue;
        port_shown[o] = 1;
        for (int v = 0; v < NUM_VCS; v++)
          note($sformatf(
               "%s: output %0d vc %0d busy %0d owner %0d next %0d available %0d, endpoint holds %0d",
               label, o, v, dut.g_switch.u_switch.va_busy[o][v],
               dut.g_switch.u_switch.va_owner[o][v], dut.g_switch.u_switch.va_next_valid[o][v],
               dut.g_switch.u_switch.available[o][v], endpoint_buffered[o][v]));
      end
`endif
    end
  endtask

  // A bulk head that waits longer than PACKET_TIMEOUT for its output VC is
  // discarded at its input and counted in IN_TRUNCATION there. Each input
  // must count exactly its packets that never arrived, and those are then
  // taken as cut.
  task automatic count_timer_cuts(input string label, output int unsigned cuts);
    int unsigned missing[NUM_PORTS];
    logic [31:0] counted;
    cuts = 0;
    foreach (missing[p]) missing[p] = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.fate != FATE_DELIVER || packet.at_risk || packet.delivered != 0) continue;
      if (packet.vc == VC_CONTROL) fail($sformatf("%s: VC0 %s never arrived", label, packet.describe()));
      else missing[packet.source]++;
    end
    for (int p = 1; p < NUM_PORTS; p++) begin
      apb.read(port_reg(p, IN_TRUNCATION), counted);
      if (counted != missing[p]) begin
        fail($sformatf("%s: input %0d lost %0d packets and counted %0d in IN_TRUNCATION", label, p,
                       missing[p], counted));
        continue;
      end
      cuts += counted;
      foreach (scoreboard.sent[i])
        if (scoreboard.sent[i].source == p && scoreboard.sent[i].delivered == 0)
          scoreboard.sent[i].at_risk = 1;
    end
    $display("FIGURE %s_bulk_cut_by_timer %0d", label, cuts);
  endtask

  // Waits for every packet that is not at risk, and reports the stuck ones
  // long before the drain limit of the bench
  task automatic settle(input string label, input int unsigned limit, output bit settled,
                        output int unsigned cuts);
    int unsigned waited;
    waited = 0;
    while (scoreboard.outstanding() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    count_timer_cuts(label, cuts);
    settled = scoreboard.outstanding() == 0;
    if (!settled) begin
      fail($sformatf("%s: %0d packets outstanding %0d cycles after the traffic stopped", label,
                     scoreboard.outstanding(), limit));
      report_stuck(label);
    end
  endtask

  // ---------------------------------------------------------------------------
  // VC0 past bulk flits held in a subswitch output stage
  // ---------------------------------------------------------------------------

  task automatic test_large_vc0_past_bulk();
    localparam int unsigned TARGET = 20;
    localparam int unsigned BULK_SOURCES[5] = '{17, 18, 3, 10, 28};
    localparam int unsigned VC0_SOURCES[3] = '{19, 21, 5};
    route_entry_t entry;
    int unsigned  latencies[$];
    int unsigned  first_id;
    int unsigned  worst;
    int unsigned  phases;
    bit           settled;
    int unsigned  cuts;

    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(TARGET);
    entry.escape_port = PORT_W'(TARGET);
    entry.minimal[TARGET] = 1'b1;
    write_row(BULK_ROW, 0, entry);
    wait_cycles(100);
    phases = length_or_full(3, 12);
    first_id = next_id;

    traffic_on = 1;
    foreach (BULK_SOURCES[i]) begin
      fork
        automatic int unsigned from = BULK_SOURCES[i];
        while (traffic_on) begin
          for (int v = VC_ESCAPE; v < NUM_VCS; v++)
          if (queued_packets(from, v) < 2)
            send(make_packet(from, v, logical_header(0, 0, 12'(BULK_ROW), 16'($urandom)),
                             8 + $urandom % 25));
          @(posedge clk);
        end
      join_none
    end
    foreach (VC0_SOURCES[i]) begin
      fork
        automatic int unsigned from = VC0_SOURCES[i];
        while (traffic_on) begin
          wait_cycles(100 + $urandom % 100);
          if (traffic_on)
            send(make_packet(from, VC_CONTROL, logical_header(0, 0, 12'(BULK_ROW), 16'($urandom)),
                             8));
        end
      join_none
    end

    // Bulk credits at the target stopped, throttled and free in turn
    for (int k = 0; k < phases; k++) begin
      for (int v = VC_ESCAPE; v < NUM_VCS; v++) credit_freeze[TARGET][v] = 1;
      wait_cycles(300);
      for (int v = VC_ESCAPE; v < NUM_VCS; v++) begin
        credit_freeze[TARGET][v] = 0;
        credit_hold_percent[TARGET][v] = 85;
      end
      wait_cycles(300);
      for (int v = VC_ESCAPE; v < NUM_VCS; v++) credit_hold_percent[TARGET][v] = 0;
      wait_cycles(300);
    end
    traffic_on = 0;
    for (int v = VC_ESCAPE; v < NUM_VCS; v++) credit_hold_percent[TARGET][v] = 0;
    settle("large_vc0_past_bulk", BULK_SETTLE_CYCLES, settled, cuts);
    if (!settled) return;
    drain("large_vc0_past_bulk");
    check_delivery("large_vc0_past_bulk", lost_total);
    if (lost_total != cuts)
      fail($sformatf("large vc0 past bulk: %0d packets lost, %0d of them cut and counted", lost_total,
                     cuts));

    tail_latencies(VC_CONTROL, 8, first_id, latencies);
    tail_figures("large_vc0_past_bulk_tail", latencies);
    worst = 0;
    foreach (latencies[i]) if (latencies[i] > worst) worst = latencies[i];
    if (worst > VC0_TAIL_LIMIT)
      fail($sformatf(
           "large vc0 past bulk: VC0 tail took %0d cycles, limit %0d", worst, VC0_TAIL_LIMIT));
  endtask

  // ---------------------------------------------------------------------------
  // Shared-pool credits contested by four subswitches
  // ---------------------------------------------------------------------------

  // Each VC of the target is fed from a different subswitch row. The endpoint
  // fails any flit beyond the credit rule, and a full pool must be filled
  // exactly, so a lost pool credit shows as well as a doubly spent one.
  task automatic test_large_pool_credits();
    localparam int unsigned TARGET = 13;
    localparam int unsigned SOURCES[NUM_VCS] = '{2, 9, 17, 26};
    int unsigned rounds;
    int unsigned packets;
    int unsigned total;
    int unsigned worst_total;

    rounds = length_or_full(40, 400);
    packets = 6 + rounds / 16;
    clear_pin_counts();
    pin_counting = 1;
    for (int v = 0; v < NUM_VCS; v++) credit_freeze[TARGET][v] = 1;
    for (int v = 0; v < NUM_VCS; v++)
      for (int n = 0; n < packets; n++)
        send(make_packet(SOURCES[v], v, one_hop(TARGET), MAX_PACKET_FLITS));
    wait_cycles(1200);
    total = buffered_total(TARGET);
    $display("SUMMARY large_pool_credits: stalled port %0d filled with %0d %0d %0d %0d flits",
             TARGET, endpoint_buffered[TARGET][0], endpoint_buffered[TARGET][1],
             endpoint_buffered[TARGET][2], endpoint_buffered[TARGET][3]);
    if (total != NUM_VCS * VC_RESERVED + SHARED_POOL)
      fail($sformatf(
           "large pool credits: %0d flits in the stalled port, expected %0d",
           total,
           NUM_VCS * VC_RESERVED + SHARED_POOL
           ));

    // Release one or two credits at a time, each raced for by four subswitches
    worst_total = 0;
    for (int k = 0; k < rounds; k++) begin
      int unsigned vc;
      vc = $urandom % NUM_VCS;
      credit_freeze[TARGET][vc] = 0;
      wait_cycles(1 + $urandom % 2);
      credit_freeze[TARGET][vc] = 1;
      wait_cycles(60);
      total = buffered_total(TARGET);
      if (total > worst_total) worst_total = total;
      if (total != NUM_VCS * VC_RESERVED + SHARED_POOL &&
          tx_data_words[TARGET] + 2 <= NUM_VCS * packets * MAX_PACKET_FLITS)
        fail($sformatf(
             "large pool credits: round %0d, %0d flits in the stalled port, expected %0d",
             k,
             total,
             NUM_VCS * VC_RESERVED + SHARED_POOL
             ));
    end
    pin_counting = 0;
    $display("FIGURE large_pool_credits_most_held %0d", worst_total);
    for (int v = 0; v < NUM_VCS; v++) credit_freeze[TARGET][v] = 0;
    wait_sink_empty(TARGET, "large_pool_credits");
    drain("large_pool_credits");
    check_delivery("large_pool_credits", lost_total);
    if (lost_total != 0) fail($sformatf("large pool credits: %0d packets lost", lost_total));
    check_counters("large_pool_credits", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Escape packet behind a blocked adaptive packet of its input VC
  // ---------------------------------------------------------------------------

  // Packet A (input 3, VC2) holds output VC2 of port 13 and is stopped by the
  // sink with its last flits past the input buffer. Packet B behind it finds
  // both adaptive VCs of port 13 owned and escapes to port 14 on VC1, which
  // sits in the same subswitch column. B must leave while A is still stopped.
  task automatic test_large_escape_hold();
    localparam int unsigned SOURCE = 3;
    localparam int unsigned BLOCKED = 13;
    localparam int unsigned ESCAPE = 14;
    localparam int unsigned FILLER = 25;
    localparam int unsigned SPARE = 5;
    localparam int unsigned LENGTH = 8;
    localparam int unsigned ESCAPE_LIMIT = ESCAPE_WAIT_CYCLES + 200;
    route_entry_t  entry;
    hmk_top_packet fillers[$];
    hmk_top_packet owner;
    hmk_top_packet blocked;
    hmk_top_packet escaping;
    int unsigned   expected[NUM_VCS];
    bit            delivered;

    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(BLOCKED);
    entry.escape_port = PORT_W'(ESCAPE);
    entry.minimal[BLOCKED] = 1'b1;
    write_row(ESCAPE_ROW, 0, entry);
    wait_cycles(100);

    // Pool and VC1 full, VC2 and VC3 each SPARE credits short of the reserve
    for (int v = VC_ESCAPE; v < NUM_VCS; v++) credit_freeze[BLOCKED][v] = 1;
    for (int n = 0; n < (VC_RESERVED + SHARED_POOL) / MAX_PACKET_FLITS; n++)
      send(make_packet(FILLER, VC_ESCAPE, one_hop(BLOCKED), MAX_PACKET_FLITS));
    send(make_packet(FILLER, VC_ADAPTIVE_A, one_hop(BLOCKED), VC_RESERVED - SPARE));
    send(make_packet(FILLER, VC_ADAPTIVE_B, one_hop(BLOCKED), VC_RESERVED - SPARE));
    expected = '{0, VC_RESERVED + SHARED_POOL, VC_RESERVED - SPARE, VC_RESERVED - SPARE};
    wait_buffered(BLOCKED, expected, 2000, "large escape hold fill");

    // VC3 owned by a stopped packet from another row, VC2 by A
    owner = make_packet(FILLER, VC_ADAPTIVE_B, one_hop(BLOCKED), LENGTH);
    send(owner);
    blocked = make_packet(SOURCE, VC_ADAPTIVE_A, one_hop(BLOCKED), LENGTH);
    send(blocked);
    expected = '{0, VC_RESERVED + SHARED_POOL, VC_RESERVED, VC_RESERVED};
    wait_buffered(BLOCKED, expected, 400, "large escape hold owners");
    wait_cycles(50);
    if (blocked.tx_head_cycle == NO_CYCLE || blocked.delivered != 0)
      fail($sformatf("large escape hold: %s not stopped at port %0d as set up", blocked.describe(),
                     BLOCKED));

    escaping = make_packet(SOURCE, VC_ADAPTIVE_A, logical_header(0, 0, 12'(ESCAPE_ROW), 16'h0),
                           LENGTH);
    send(escaping);
    wait_delivered(escaping, ESCAPE_LIMIT + 100, delivered);
    if (!delivered)
      fail($sformatf(
           "large escape hold: escape %s not delivered %0d cycles after %s stopped",
           escaping.describe(),
           ESCAPE_LIMIT + 100,
           blocked.describe()
           ));
    else begin
      $display("FIGURE large_escape_hold_tail_cycles %0d",
               escaping.tx_tail_cycle - escaping.rx_pin_cycle);
      if (escaping.out_port != ESCAPE || escaping.out_vc != VC_ESCAPE)
        fail($sformatf("large escape hold: %s left on port %0d vc %0d", escaping.describe(),
                       escaping.out_port, escaping.out_vc));
      if (escaping.tx_tail_cycle - escaping.rx_pin_cycle > ESCAPE_LIMIT)
        fail($sformatf(
             "large escape hold: escape packet took %0d cycles, limit %0d",
             escaping.tx_tail_cycle - escaping.rx_pin_cycle,
             ESCAPE_LIMIT
             ));
    end
    if (blocked.delivered != 0) fail("large escape hold: packet A completed before the release");

    for (int v = VC_ESCAPE; v < NUM_VCS; v++) credit_freeze[BLOCKED][v] = 0;
    wait_sink_empty(BLOCKED, "large_escape_hold");
    drain("large_escape_hold");
    if (!delivered)
      note($sformatf("large escape hold: after the release %s left on port %0d vc %0d, tail at %0d",
                     escaping.describe(), escaping.out_port, escaping.out_vc,
                     longint'(escaping.tx_tail_cycle)));
    check_delivery("large_escape_hold", lost_total);
    if (lost_total != 0) fail($sformatf("large escape hold: %0d packets lost", lost_total));
  endtask

  // ---------------------------------------------------------------------------
  // Committed packets on a dead output
  // ---------------------------------------------------------------------------

  // Allocation record of an input VC in the switch core. Only names that
  // both switch cores declare can be used, because Verilator resolves the
  // reference in either branch of the generate.
  function automatic bit committed(input int unsigned port, input int unsigned vc);
`ifdef HMK_LARGE
    return dut.g_switch.u_switch.allocated[port*NUM_VCS+vc];
`else
    return 1'b0;
`endif
  endfunction

  // Packet A (DEATH_SOURCE, VC2) is committed to DEATH_PORT and stopped by
  // the sink after DEATH_SENT_FLITS flits, with its rest at its input and
  // packet B behind it on the same input VC for DEATH_OTHER. The link of
  // DEATH_PORT is then cut both ways until the watchdog declares it dead.
  task automatic death_setup(input string label, output hmk_top_packet held,
                             output hmk_top_packet behind, output longint unsigned cut,
                             output longint unsigned dead_cycle);
    int unsigned expected[NUM_VCS];
    logic [31:0] status;

    // VC1 and the pool full, VC2 DEATH_SENT_FLITS short of its reserve
    for (int v = VC_ESCAPE; v <= VC_ADAPTIVE_A; v++) credit_freeze[DEATH_PORT][v] = 1;
    for (int n = 0; n < (VC_RESERVED + SHARED_POOL) / MAX_PACKET_FLITS; n++)
      send(make_packet(DEATH_FILLER, VC_ESCAPE, one_hop(DEATH_PORT), MAX_PACKET_FLITS));
    send(make_packet(DEATH_FILLER, VC_ADAPTIVE_A, one_hop(DEATH_PORT),
                     VC_RESERVED - DEATH_SENT_FLITS));
    expected = '{0, VC_RESERVED + SHARED_POOL, VC_RESERVED - DEATH_SENT_FLITS, 0};
    wait_buffered(DEATH_PORT, expected, 2000, {label, " fill"});

    held = make_packet(DEATH_SOURCE, VC_ADAPTIVE_A, one_hop(DEATH_PORT), MAX_PACKET_FLITS);
    send(held);
    behind = make_packet(DEATH_SOURCE, VC_ADAPTIVE_A, one_hop(DEATH_OTHER), 8);
    send(behind);
    expected = '{0, VC_RESERVED + SHARED_POOL, VC_RESERVED, 0};
    wait_buffered(DEATH_PORT, expected, 400, {label, " stop"});
    wait_cycles(50);
    if (held.tx_head_cycle == NO_CYCLE || !committed(DEATH_SOURCE, VC_ADAPTIVE_A) ||
        behind.delivered != 0)
      fail($sformatf("%s: %s not committed and stopped as set up", label, held.describe()));

    scoreboard.mark_at_risk(DEATH_PORT);
    risk_port = DEATH_PORT;
    cut = cycle;
    serdes_cut[0][DEATH_PORT] = 1;
    serdes_cut[1][DEATH_PORT] = 1;

    // The sink drains behind the cut, as a peer does that restarts
    wait_cycles(8);
    for (int v = 0; v < NUM_VCS; v++) credit_freeze[DEATH_PORT][v] = 0;
    do apb.read(port_reg(DEATH_PORT, PORT_STATUS), status);
    while (!status[PORT_STATUS_DEAD] && cycle < cut + 4 * DEATH_DECISION_CYCLES);
    dead_cycle = apb.last_setup_cycle;
    if (!status[PORT_STATUS_DEAD]) fail($sformatf("%s: port %0d not dead after the cut", label, DEATH_PORT));
    $display("FIGURE %s_cut_to_dead_cycles %0d", label, dead_cycle - cut);

    // Live bit and status read against the last control word at the pin
    if (live_fall_cycle[DEATH_PORT] == NO_CYCLE || live_fall_cycle[DEATH_PORT] < cut)
      fail($sformatf("%s: no fall of the live bit of port %0d after the cut", label, DEATH_PORT));
    else begin
      $display("FIGURE %s_control_to_mask_cycles %0d (live bit), %0d (PORT_STATUS read)", label,
               live_fall_cycle[DEATH_PORT] - rx_control_cycle[DEATH_PORT],
               dead_cycle - rx_control_cycle[DEATH_PORT]);
      if (live_fall_cycle[DEATH_PORT] - rx_control_cycle[DEATH_PORT] <= DEATH_DECISION_CYCLES ||
          live_fall_cycle[DEATH_PORT] - rx_control_cycle[DEATH_PORT] >
          DEATH_DECISION_CYCLES + DEATH_MASK_CYCLES)
        fail($sformatf("%s: live bit fell %0d cycles after the last control word, expected %0d to %0d",
                       label, live_fall_cycle[DEATH_PORT] - rx_control_cycle[DEATH_PORT],
                       DEATH_DECISION_CYCLES + 1, DEATH_DECISION_CYCLES + DEATH_MASK_CYCLES));
    end
    model.link_up[DEATH_PORT] = 0;
  endtask

  // While the port is dead the rest of A stays at its input, and B with it
  task automatic check_held(input string label, input hmk_top_packet behind,
                            input longint unsigned dead_cycle);
    logic [31:0] truncations;
    wait_cycles(DEATH_HOLD_CYCLES);
    apb.read(port_reg(DEATH_SOURCE, IN_TRUNCATION), truncations);
    if (!committed(DEATH_SOURCE, VC_ADAPTIVE_A))
      fail($sformatf("%s: packet to dead port %0d left its input within %0d cycles of the death",
                     label, DEATH_PORT, cycle - dead_cycle));
    if (truncations != 0)
      fail($sformatf("%s: IN_TRUNCATION[%0d] %0d before the packet timer", label, DEATH_SOURCE,
                     truncations));
    if (behind.delivered != 0)
      fail($sformatf("%s: %s passed the packet held for the dead port", label, behind.describe()));
  endtask

  // The link stays cut, so the packet timer truncates A at its input and B
  // leaves after it
  task automatic test_large_death_hold();
    hmk_top_packet   held;
    hmk_top_packet   behind;
    longint unsigned cut;
    longint unsigned dead_cycle;
    longint unsigned truncated_cycle;
    logic [31:0]     value;
    bit              delivered;

    death_setup("large_death_hold", held, behind, cut, dead_cycle);
    check_held("large_death_hold", behind, dead_cycle);

    do apb.read(port_reg(DEATH_SOURCE, IN_TRUNCATION), value);
    while (value == 0 && cycle < cut + DEFAULT_PACKET_TIMEOUT + TIMER_SLACK_CYCLES + POLL_SLACK_CYCLES);
    truncated_cycle = apb.last_setup_cycle;
    $display("FIGURE large_death_hold_cut_to_truncation_cycles %0d", truncated_cycle - cut);
    if (value != 1)
      fail($sformatf("large death hold: IN_TRUNCATION[%0d] %0d by cycle %0d, expected 1", DEATH_SOURCE,
                     value, truncated_cycle));
    wait_delivered(behind, 500, delivered);
    if (!delivered) fail($sformatf("large death hold: %s not delivered after the truncation", behind.describe()));
    else $display("FIGURE large_death_hold_behind_tail_after_truncation_cycles %0d",
                  longint'(behind.tx_tail_cycle) - longint'(truncated_cycle));
    if (committed(DEATH_SOURCE, VC_ADAPTIVE_A))
      fail("large death hold: input VC still committed after the truncation");
    apb.read(port_reg(DEATH_PORT, DROP_NO_PORT), value);
    $display("SUMMARY large_death_hold: DROP_NO_PORT[%0d] %0d, %s truncated at its input", DEATH_PORT,
             value, held.describe());

    // The other ports carry on while the link stays down
    for (int p = 1; p < NUM_PORTS; p++) begin
      int unsigned to;
      to = (p == DEATH_OTHER) ? DEATH_OTHER + 1 : DEATH_OTHER;
      if (p == DEATH_PORT) continue;
      send(make_packet(p, p % NUM_VCS, one_hop(to), 1 + $urandom % 16));
    end
    wait_cycles(1000);
    foreach (scoreboard.sent[i])
      if (!scoreboard.sent[i].at_risk && scoreboard.sent[i].delivered != 1)
        fail($sformatf("large death hold: %s not delivered", scoreboard.sent[i].describe()));
  endtask

  // The link returns before the packet timer, so the rest of A is forwarded
  // from the input and dropped at the output, and nothing is truncated. The
  // timer is raised so that the bring-up fits well within it.
  task automatic test_large_death_return();
    hmk_top_packet   held;
    hmk_top_packet   behind;
    hmk_top_packet   after;
    longint unsigned cut;
    longint unsigned dead_cycle;
    longint unsigned up_cycle;
    logic [31:0]     status;
    logic [31:0]     value;
    bit              delivered;

    apb.write(PACKET_TIMEOUT, RETURN_TIMEOUT);
    death_setup("large_death_return", held, behind, cut, dead_cycle);
    check_held("large_death_return", behind, dead_cycle);

    serdes_cut[0][DEATH_PORT] = 0;
    serdes_cut[1][DEATH_PORT] = 0;
    do apb.read(port_reg(DEATH_PORT, PORT_STATUS), status);
    while (!status[PORT_STATUS_LINK_UP] && cycle < cut + RETURN_TIMEOUT);
    up_cycle = apb.last_setup_cycle;
    if (!status[PORT_STATUS_LINK_UP] || status[PORT_STATUS_DEAD] || !status[PORT_STATUS_MASKED])
      fail($sformatf("large death return: status %08h after the link came back, expected up and masked",
                     status));
    $display("FIGURE large_death_return_cut_to_up_cycles %0d", up_cycle - cut);

    // Masked, not dead: the committed packet goes on
    wait_delivered(behind, 600, delivered);
    if (!delivered)
      fail($sformatf("large death return: %s not delivered after the link returned", behind.describe()));
    else $display("FIGURE large_death_return_up_to_behind_tail_cycles %0d",
                  longint'(behind.tx_tail_cycle) - longint'(up_cycle));
    if (committed(DEATH_SOURCE, VC_ADAPTIVE_A))
      fail("large death return: input VC still committed after the link returned");

    while (cycle < cut + RETURN_TIMEOUT + TIMER_SLACK_CYCLES + POLL_SLACK_CYCLES) @(posedge clk);
    apb.read(port_reg(DEATH_SOURCE, IN_TRUNCATION), value);
    if (value != 0)
      fail($sformatf("large death return: IN_TRUNCATION[%0d] %0d, expected 0", DEATH_SOURCE, value));
    apb.read(port_reg(DEATH_PORT, DROP_NO_PORT), value);
    $display("SUMMARY large_death_return: DROP_NO_PORT[%0d] %0d, %s went on after the return",
             DEATH_PORT, value, held.describe());

    // Re-enabled, the port carries new traffic
    apb.write(port_reg(DEATH_PORT, PORT_CTRL), PORT_CTRL_REENABLE);
    wait_port_live(DEATH_PORT, "large death return re-enable");
    model.link_up[DEATH_PORT] = 1;
    recovered_cycle = cycle;
    risk_port = -2;
    after = make_packet(DEATH_SOURCE, VC_ADAPTIVE_A, one_hop(DEATH_PORT), MAX_PACKET_FLITS);
    send(after);
    wait_delivered(after, 1000, delivered);
    if (!delivered)
      fail($sformatf("large death return: %s not delivered after the re-enable", after.describe()));
    drain("large_death_return");
    check_delivery("large_death_return", lost_total);
  endtask

  // ---------------------------------------------------------------------------
  // Use case 4: upsets in the switch state
  // ---------------------------------------------------------------------------

`ifdef HMK_LARGE
  localparam int unsigned LARGE_UPSET_FLIPS = 300;

  // One flip through the agent in the switch core, made at the next falling
  // edge. A word flip waits for a word in the column register of its port.
  task automatic large_upset(input int unsigned group, input int unsigned hold,
                             input int unsigned word_slot, output bit hit);
    @(posedge clk);
    hmk_top_upset_pkg::group = group;
    hmk_top_upset_pkg::hold = hold;
    hmk_top_upset_pkg::word_slot = word_slot;
    hmk_top_upset_pkg::done = 0;
    hmk_top_upset_pkg::go = 1;
    wait (hmk_top_upset_pkg::done);
    hit = hmk_top_upset_pkg::hit;
  endtask

  // One flip at a time under VC0 and bulk traffic, in each voted group of the
  // switch, in the age, order and pointer state that is not protected, and in
  // column register words. No packet is lost or changed, VOTE_CORRECTED adds
  // one for each cycle with a wrong copy and OUT_ECC_CORRECTED one for each
  // flipped word.
  task automatic test_large_upset();
    int unsigned flips       [hmk_top_upset_pkg::GROUPS];
    int unsigned word_flips  [3];
    int unsigned held;
    int unsigned total;
    int unsigned corrected_before;
    int unsigned voted_flips;
    logic [31:0] value;

    simple_tables();
    traffic_on = 1;
    for (int p = 1; p < NUM_PORTS; p++)
      for (int v = VC_ESCAPE; v < NUM_VCS; v++) credit_hold_percent[p][v] = 20;
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        run_bulk(source);
        run_control(source, LARGE_UPSET_FLIPS * 20);
      join_none
    end
    wait_cycles(500);
    apb.read(VOTE_CORRECTED, value);
    corrected_before = value;

    for (int g = 0; g < hmk_top_upset_pkg::GROUPS; g++) flips[g] = 0;
    for (int k = 0; k < 3; k++) word_flips[k] = 0;
    held = 0;
    total = 0;
    for (int n = 0; n < LARGE_UPSET_FLIPS; n++) begin
      int unsigned g;
      int unsigned hold;
      int unsigned slot;
      bit          hit;
      g = n % hmk_top_upset_pkg::GROUPS;
      hold = (g < hmk_top_upset_pkg::VOTED_GROUPS && ($urandom % 4) == 0) ? 2 + $urandom % 3 : 1;
      slot = $urandom % 3;
      hit = 0;
      for (int t = 0; t < 200 && !hit; t++) large_upset(g, hold, slot, hit);
      if (!hit) fail($sformatf("large_upset: no word seen at port %0d in 200 cycles",
                               hmk_top_upset_pkg::WORD_PORTS[slot]));
      flips[g]++;
      if (g == hmk_top_upset_pkg::GROUP_WORD) word_flips[slot]++;
      if (g < hmk_top_upset_pkg::VOTED_GROUPS) begin
        total += hold;
        if (hold > 1) held++;
      end
      wait_cycles(10 + $urandom % 10);
    end
    drain("large_upset");
    check_delivery("large_upset", lost_total);
    if (lost_total != 0) fail($sformatf("large_upset: %0d packets lost", lost_total));

    voted_flips = 0;
    for (int g = 0; g < hmk_top_upset_pkg::VOTED_GROUPS; g++) voted_flips += flips[g];
    apb.read(VOTE_CORRECTED, value);
    $display("SUMMARY large_upset: %0d copy flips in %0d voted groups, %0d of them held, %0d cycles with a wrong copy; VOTE_CORRECTED %0d, %0d before the flips",
             voted_flips, hmk_top_upset_pkg::VOTED_GROUPS, held, total, value, corrected_before);
    $display("SUMMARY large_upset: %0d flips in order matrices, %0d in age fields, %0d in a column pointer",
             flips[hmk_top_upset_pkg::GROUP_ORDER], flips[hmk_top_upset_pkg::GROUP_AGE],
             flips[hmk_top_upset_pkg::GROUP_POINTER]);
    $display("FIGURE large_upset_wrong_copy_cycles %0d", total);
    $display("FIGURE large_upset_vote_corrected %0d", value - corrected_before);
    if (value - corrected_before != total)
      fail($sformatf("large_upset: VOTE_CORRECTED rose by %0d for %0d cycles with a wrong copy",
                     value - corrected_before, total));

    for (int k = 0; k < 3; k++) begin
      apb.read(port_reg(hmk_top_upset_pkg::WORD_PORTS[k], OUT_ECC_CORRECTED), value);
      $display("SUMMARY large_upset: %0d column register words flipped at port %0d, OUT_ECC_CORRECTED %0d",
               word_flips[k], hmk_top_upset_pkg::WORD_PORTS[k], value);
      if (value != word_flips[k])
        fail($sformatf("large_upset: OUT_ECC_CORRECTED[%0d] %0d for %0d flipped words",
                       hmk_top_upset_pkg::WORD_PORTS[k], value, word_flips[k]));
    end
    for (int p = 1; p < NUM_PORTS; p++) begin
      apb.read_expect(port_reg(p, IN_ECC_CORRECTED), 0, "large_upset IN_ECC_CORRECTED");
      if (p != hmk_top_upset_pkg::WORD_PORTS[0] && p != hmk_top_upset_pkg::WORD_PORTS[1] &&
          p != hmk_top_upset_pkg::WORD_PORTS[2])
        apb.read_expect(port_reg(p, OUT_ECC_CORRECTED), 0, "large_upset OUT_ECC_CORRECTED");
    end
    check_counters("large_upset", 1);
  endtask
`endif

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  initial full_length = $test$plusargs("full");

`ifdef HMK_LARGE
  `HMK_TOP_TEST("large_latency", test_large_latency())
  `HMK_TOP_TEST("large_vc0_load", test_large_vc0_load())
  `HMK_TOP_TEST("large_uniform", test_large_uniform())
  `HMK_TOP_TEST("large_hotspot", test_large_hotspot())
  `HMK_TOP_TEST("large_stream", test_large_stream())
  `HMK_TOP_TEST("large_vc0_past_bulk", test_large_vc0_past_bulk())
  `HMK_TOP_TEST("large_pool_credits", test_large_pool_credits())
  `HMK_TOP_TEST("large_escape_hold", test_large_escape_hold())
  `HMK_TOP_TEST("large_death_hold", test_large_death_hold())
  `HMK_TOP_TEST("large_death_return", test_large_death_return())
  `HMK_TOP_TEST("large_upset", test_large_upset())
`endif
