// =============================================================================
// hmk_top_period_tests.svh
// Link death at other heartbeat periods
// =============================================================================

  localparam int unsigned PERIOD_SMALLEST        = 16;
  localparam int unsigned PERIOD_MIDDLE          = 135;
  localparam int unsigned PERIOD_LARGEST         = 255;
  localparam int unsigned PERIOD_PEER            = 2;
  localparam int unsigned PERIOD_RETRAIN_CYCLES  = 600;
  localparam int unsigned PERIOD_GAPS            = 6;
  localparam int          PERIOD_GAP_OFFSETS[PERIOD_GAPS] = '{-8, -1, 0, 1, 2, 8};

  // ---------------------------------------------------------------------------
  // Control word spacing at the router transmit pins
  // ---------------------------------------------------------------------------

  bit              period_spacing_on;
  longint unsigned period_control_last    [NUM_PORTS];
  int unsigned     period_control_longest [NUM_PORTS];
  int unsigned     period_control_shortest[NUM_PORTS];
  int unsigned     period_control_gaps    [NUM_PORTS];

  initial period_spacing_on = 0;

  always @(posedge clk) begin
    link_word_t word;
    if (period_spacing_on)
      for (int p = 1; p < NUM_PORTS; p++) begin
        word = link_tx_word[p];
        if (link_tx_valid[p] && word.kind == KIND_CONTROL) begin
          if (period_control_last[p] != NO_CYCLE) begin
            if (cycle - period_control_last[p] > period_control_longest[p])
              period_control_longest[p] = int'(cycle - period_control_last[p]);
            if (cycle - period_control_last[p] < period_control_shortest[p])
              period_control_shortest[p] = int'(cycle - period_control_last[p]);
            period_control_gaps[p]++;
          end
          period_control_last[p] = cycle;
        end
      end
  end

  // ---------------------------------------------------------------------------
  // Period change
  // ---------------------------------------------------------------------------

  // The router and every endpoint move to one period. From 64 to any legal
  // period each side keeps 4 x period above the peer's H plus one, so the
  // change must neither kill nor retrain a link. The spacing is measured only
  // in the second half of the wait, because the specification does not say
  // which H governs the gap in progress at the write. One packet each way
  // first ends the answering state of every link, in which INIT_ACKs are sent
  // besides the heartbeats.
  task automatic set_heartbeat_period(input int unsigned period, input string label);
    int unsigned deaths_before;
    int unsigned deaths_after;
    int unsigned retrains_before;
    int unsigned retrains_after;
    int unsigned longest;
    int unsigned spacing;

    for (int p = 1; p < NUM_PORTS; p++)
      send(make_packet(p, VC_ESCAPE, hop_to(p), 4));
    drain({label, " loop"});

    read_sum(LINK_DEATH, -1, deaths_before);
    read_sum(LINK_RETRAIN, -1, retrains_before);

    apb.write(HEARTBEAT_PERIOD, period);
    for (int p = 0; p < BENCH_SLOTS; p++) endpoint_heartbeat_period[p] = period;
    apb.read_expect(HEARTBEAT_PERIOD, period, {label, " HEARTBEAT_PERIOD"});

    longest = period > DEFAULT_HEARTBEAT_PERIOD ? period : DEFAULT_HEARTBEAT_PERIOD;
    wait_cycles(4 * longest);

    // Idle links: one control word every H - 1 cycles exactly, H rounded down
    spacing = period / 2;
    for (int p = 1; p < NUM_PORTS; p++) begin
      period_control_last[p] = NO_CYCLE;
      period_control_longest[p] = 0;
      period_control_gaps[p] = 0;
      period_control_shortest[p] = NO_CYCLE;
    end
    period_spacing_on = 1;
    wait_cycles(4 * longest);
    period_spacing_on = 0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      $display("SUMMARY %s: port %0d idle, %0d control word gaps of %0d to %0d cycles, H %0d",
               label, p, period_control_gaps[p], period_control_shortest[p],
               period_control_longest[p], spacing);
      if (period_control_longest[p] != spacing - 1 || period_control_shortest[p] != spacing - 1 ||
          period_control_gaps[p] < 4 * longest / spacing - 1)
        fail($sformatf("%s: port %0d idle, %0d control word gaps of %0d to %0d cycles, expected %0d",
                       label, p, period_control_gaps[p], period_control_shortest[p],
                       period_control_longest[p], spacing - 1));
    end

    read_sum(LINK_DEATH, -1, deaths_after);
    read_sum(LINK_RETRAIN, -1, retrains_after);
    if (deaths_after != deaths_before || retrains_after != retrains_before)
      fail($sformatf("%s: period change to %0d raised LINK_DEATH by %0d and LINK_RETRAIN by %0d",
                     label, period, deaths_after - deaths_before,
                     retrains_after - retrains_before));
    for (int p = 1; p < NUM_PORTS; p++) wait_port_live(p, {label, " period change"});
  endtask

  // ---------------------------------------------------------------------------
  // Drops of one or both directions of the gap port
  // ---------------------------------------------------------------------------

  bit          period_stream_on;
  int unsigned period_endpoint_falls;
  logic        period_endpoint_up_last;

  initial begin
    period_stream_on = 0;
    period_endpoint_falls = 0;
    period_endpoint_up_last = 0;
  end

  always @(posedge clk) begin
    if (period_endpoint_up_last && !gen_link[GAP_PORT].endpoint.ctrl.link_up)
      period_endpoint_falls++;
    period_endpoint_up_last = gen_link[GAP_PORT].endpoint.ctrl.link_up;
  end

  task automatic period_stream(input int unsigned source, input int unsigned target);
    while (period_stream_on) begin
      if (queued_packets(source, VC_ESCAPE) + queued_packets(source, VC_ADAPTIVE_A) < 3)
        send(make_packet(source, ($urandom % 2) ? VC_ESCAPE : VC_ADAPTIVE_A, hop_to(target),
                         random_length()));
      wait_cycles(1 + $urandom % 16);
    end
  endtask

  // A drop of at most three periods is recovered by retry alone. A drop of
  // four periods kills the link at each side whose receive direction was cut.
  task automatic period_drop(input int unsigned period, input int unsigned cycles,
                             input bit toward_router, input bit toward_endpoint,
                             input bit traffic);
    logic  [31:0] deaths_before;
    logic  [31:0] deaths_after;
    logic  [31:0] retrains_before;
    logic  [31:0] retrains_after;
    logic  [31:0] status;
    int unsigned  falls_before;
    bit           fatal;
    string        label;

    fatal = cycles >= 4 * period;
    label = $sformatf("period %0d drop %0d%s%s", period, cycles,
                      toward_router ? " toward router" : "",
                      toward_endpoint ? " toward endpoint" : "");
    read_port(GAP_PORT, LINK_DEATH, deaths_before);
    read_port(GAP_PORT, LINK_RETRAIN, retrains_before);
    falls_before = period_endpoint_falls;

    if (traffic) begin
      period_stream_on = 1;
      fork
        period_stream(GAP_PORT, PERIOD_PEER);
        period_stream(PERIOD_PEER, GAP_PORT);
      join_none
      wait_cycles(300);
    end

    serdes_cut[0][GAP_PORT] = toward_router;
    serdes_cut[1][GAP_PORT] = toward_endpoint;
    wait_cycles(cycles);
    serdes_cut[0][GAP_PORT] = 0;
    serdes_cut[1][GAP_PORT] = 0;

    // Any death decision falls within four periods of the end of the drop
    wait_cycles(4 * period + PERIOD_RETRAIN_CYCLES);
    period_stream_on = 0;

    read_port(GAP_PORT, LINK_DEATH, deaths_after);
    read_port(GAP_PORT, LINK_RETRAIN, retrains_after);
    read_port(GAP_PORT, PORT_STATUS, status);
    $display("SUMMARY period_drop: %s, LINK_DEATH +%0d, LINK_RETRAIN +%0d, endpoint left up %0d times, status %08h",
             label, deaths_after - deaths_before, retrains_after - retrains_before,
             period_endpoint_falls - falls_before, status);

    if (!fatal) begin
      if (deaths_after != deaths_before || retrains_after != retrains_before ||
          period_endpoint_falls != falls_before)
        fail($sformatf(
             "%s: LINK_DEATH +%0d, LINK_RETRAIN +%0d, endpoint left up %0d times, expected none",
             label, deaths_after - deaths_before, retrains_after - retrains_before,
             period_endpoint_falls - falls_before));
      if (!status[PORT_STATUS_LIVE])
        fail($sformatf("%s: status %08h after the drop, expected live", label, status));
    end else if (toward_router) begin
      if (deaths_after - deaths_before != 1)
        fail($sformatf("%s: LINK_DEATH rose by %0d, expected 1", label,
                       deaths_after - deaths_before));
      if (!status[PORT_STATUS_MASKED] || status[PORT_STATUS_LIVE])
        fail($sformatf("%s: status %08h after the death, expected masked", label, status));
    end else begin
      // The endpoint dies alone, and its INIT retrains the router
      if (deaths_after != deaths_before || retrains_after - retrains_before != 1 ||
          period_endpoint_falls - falls_before != 1)
        fail($sformatf(
             "%s: LINK_DEATH +%0d, LINK_RETRAIN +%0d, endpoint left up %0d times, expected 0, 1 and 1",
             label, deaths_after - deaths_before, retrains_after - retrains_before,
             period_endpoint_falls - falls_before));
      if (status[PORT_STATUS_MASKED] || !status[PORT_STATUS_LIVE])
        fail($sformatf("%s: status %08h after the retrain, expected live", label, status));
    end

    if (!status[PORT_STATUS_LIVE]) begin
      int unsigned tries;
      tries = 0;
      while (!status[PORT_STATUS_LINK_UP] && tries < 400) begin
        read_port(GAP_PORT, PORT_STATUS, status);
        tries++;
      end
      apb.write(port_reg(GAP_PORT, PORT_CTRL), PORT_CTRL_REENABLE);
      wait_port_live(GAP_PORT, label);
    end
    drain(label);
    gap_port_loop();
  endtask

  // ---------------------------------------------------------------------------
  // Gap and drop sweep
  // ---------------------------------------------------------------------------

  task automatic period_death_gap(input int unsigned period);
    string label;
    label = $sformatf("death_gap_p%0d", period);
    set_heartbeat_period(period, label);
    gap_port_loop();

    for (int k = 0; k < PERIOD_GAPS; k++)
      death_gap_case(int'(4 * period) + PERIOD_GAP_OFFSETS[k], period);

    // Retry bound, under a stream each way
    period_drop(period, 3 * period, 1, 1, 1);
    period_drop(period, 3 * period, 0, 1, 1);
    period_drop(period, 3 * period, 1, 0, 1);

    // Death time, on an idle link
    period_drop(period, 4 * period, 0, 1, 0);
    period_drop(period, 4 * period, 1, 1, 0);

    drain(label);
    check_delivery(label, lost_total);
    if (lost_total != 0) fail($sformatf("%s: %0d packets lost", label, lost_total));
    check_counters(label, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Link death under traffic
  // ---------------------------------------------------------------------------

  // Cut to mask over APB, and the live bit against the last control word
  task automatic period_wait_masked(input int unsigned port, input longint unsigned cut,
                                    input int unsigned period, input string label,
                                    output longint unsigned masked);
    logic [31:0] status;
    int unsigned death_cycles;
    death_cycles = 4 * period;
    masked = NO_CYCLE;
    do begin
      apb.read(port_reg(port, PORT_STATUS), status);
      if (status[PORT_STATUS_MASKED]) masked = apb.last_setup_cycle;
    end while (masked == NO_CYCLE && cycle < cut + 4 * death_cycles);
    if (masked == NO_CYCLE) begin
      fail($sformatf("%s: port %0d not masked %0d cycles after the cut", label, port,
                     4 * death_cycles));
      return;
    end
    $display("FIGURE small_%s_cut_to_mask_cycles %0d", label, masked - cut);
    if (masked - cut < death_cycles - period ||
        masked - cut > death_cycles + MASK_CYCLES + APB_POLL_CYCLES)
      fail($sformatf("%s: masked %0d cycles after the cut, expected %0d to %0d", label,
                     masked - cut, death_cycles - period, death_cycles + MASK_CYCLES));
    if (!status[PORT_STATUS_DEAD] || status[PORT_STATUS_LIVE])
      fail($sformatf("%s: status %08h after the mask", label, status));

    if (live_fall_cycle[port] == NO_CYCLE || live_fall_cycle[port] < cut) begin
      fail($sformatf("%s: no fall of the live bit of port %0d after the cut", label, port));
      return;
    end
    $display("FIGURE small_%s_control_to_mask_cycles %0d", label,
             live_fall_cycle[port] - rx_control_cycle[port]);
    if (live_fall_cycle[port] - rx_control_cycle[port] <= death_cycles ||
        live_fall_cycle[port] - rx_control_cycle[port] > death_cycles + MASK_CYCLES)
      fail($sformatf("%s: live bit fell %0d cycles after the last control word, expected %0d to %0d",
                     label, live_fall_cycle[port] - rx_control_cycle[port], death_cycles + 1,
                     death_cycles + MASK_CYCLES));
  endtask

  // Both directions of port 5 cut under traffic, with port 6 in its link
  // group, and restored after the packet timeout
  task automatic period_link_death(input int unsigned period);
    localparam int unsigned PORT = 5;
    localparam int unsigned PARTNER = 6;
    localparam int unsigned DEAD_CYCLES = 2600;
    longint unsigned        cut;
    longint unsigned        masked;
    logic            [31:0] value;
    string                  label;

    label = $sformatf("link_death_p%0d", period);
    set_heartbeat_period(period, label);
    program_tables();
    apb.write(link_group(PARTNER), PORT);
    model.link_group[PARTNER] = PORT;
    model.flap_port = PORT;
    start_background();
    wait_cycles(1500);

    arm_tracker(PORT);
    risk_port = PORT;
    scoreboard.mark_at_risk(PORT);
    cut = cycle;
    serdes_cut[0][PORT] = 1;
    serdes_cut[1][PORT] = 1;

    period_wait_masked(PORT, cut, period, label, masked);
    if (masked == NO_CYCLE) return;
    model.link_up[PORT] = 0;

    // Packets that won the port before the mask may still be replayed or cut
    wait_cycles(MASK_CYCLES);
    masked_port = PORT;

    // The router's window is taken at its first INIT, up to H after the death
    while (track_death_cycle[SIDE_ROUTER][PORT] == NO_CYCLE && cycle < cut + 8 * period)
      @(posedge clk);
    if (track_death_cycle[SIDE_ROUTER][PORT] == NO_CYCLE) begin
      fail($sformatf("%s: router port %0d sent no INIT %0d cycles after the cut", label, PORT,
                     8 * period));
      return;
    end
    check_unknown(label, PORT);

    // Dead past the packet timer, so committed packets are truncated
    if (cycle < masked + DEAD_CYCLES) wait_cycles(int'(masked + DEAD_CYCLES - cycle));
    restore_link(PORT, {label, " restore"});

    wait_cycles(1500);
    stop_traffic();
    model.flap_port = -1;
    drain(label);
    check_delivery(label, lost_total);
    death_ledger(label, PORT, 1, 1);
    apb.read_expect(port_reg(PORT, LINK_DEATH), 1, {label, " LINK_DEATH"});
    apb.read(IRQ_STATUS, value);
    if (value[1:0] != 2'b11)
      fail($sformatf("%s: IRQ_STATUS %08h, expected LINK_DEATH and PORT_MASKED set", label,
                     value));
    credit_probe(1, PORT, label);
  endtask

  `HMK_TOP_TEST("top_death_gap_p16", period_death_gap(PERIOD_SMALLEST))
  `HMK_TOP_TEST("top_death_gap_p135", period_death_gap(PERIOD_MIDDLE))
  `HMK_TOP_TEST("top_death_gap_p255", period_death_gap(PERIOD_LARGEST))
  `HMK_TOP_TEST("top_link_death_p16", period_link_death(PERIOD_SMALLEST))
  `HMK_TOP_TEST("top_link_death_p255", period_link_death(PERIOD_LARGEST))
