// =============================================================================
// hmk_top_route_tests.svh
// Route and output VC hand-over tests
// =============================================================================

  localparam int unsigned STEADY_PORT = 1;
  localparam int unsigned FLAP_PORT = 6;
  localparam int unsigned STEADY_ROW = 6;
  localparam int unsigned FLAP_ROW = 7;
  localparam int unsigned LIVE_QUEUED = 2;
  localparam int unsigned LIVE_GAP_MIN = 120;
  localparam int unsigned LIVE_GAP_SPAN = 101;
  localparam int unsigned ENABLE_OFF_SPAN = 61;
  localparam int unsigned HANDOVER_PORT = 4;
  localparam int unsigned HANDOVER_ROW = 30;
  localparam int unsigned HANDOVER_QUEUED = 4;
  localparam int unsigned HANDOVER_WARMUP = 300;
  localparam int unsigned HANDOVER_WINDOW = 4000;
  localparam int unsigned HANDOVER_SHOWN = 12;

  // ---------------------------------------------------------------------------
  // Heads waiting for a port that stops being live
  // ---------------------------------------------------------------------------

  // The adaptive sets exclude the arrival port, so a bulk packet whose
  // minimal port is its own arrival port leaves on VC1 of the escape port
  function automatic void exclude_arrival(hmk_top_packet packet);
    for (int i = packet.legal_port.size() - 1; i >= 0; i--) begin
      if (packet.legal_port[i] == packet.source &&
          packet.legal_vc[i] inside {VC_ADAPTIVE_A, VC_ADAPTIVE_B}) begin
        packet.legal_port.delete(i);
        packet.legal_vc.delete(i);
        packet.legal_header.delete(i);
      end
    end
  endfunction

  function automatic int unsigned row_of(hmk_top_packet packet);
    return 32'(packet.data[0][59:48]);
  endfunction

  // Two packets of one or two flits queued on every VC, alternating rows
  task automatic live_stream(input int unsigned source, input bit source_at_risk);
    hmk_top_packet packet;
    int unsigned   turn  [NUM_VCS];
    int unsigned   row;
    for (int v = 0; v < NUM_VCS; v++) turn[v] = $urandom % 2;
    while (traffic_on) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        while (queued_packets(source, v) < LIVE_QUEUED) begin
          row = turn[v] ? FLAP_ROW : STEADY_ROW;
          turn[v] = !turn[v];
          packet = make_packet(source, v, logical_header(0, 0, 12'(row), 16'($urandom)),
                               1 + $urandom % 2);
          send(packet);
          exclude_arrival(packet);
          if (source_at_risk) packet.at_risk = 1;
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic live_tables();
    route_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(STEADY_PORT);
    entry.escape_port = PORT_W'(STEADY_PORT);
    entry.minimal[STEADY_PORT] = 1'b1;
    write_row(STEADY_ROW, 0, entry);
    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(FLAP_PORT);
    entry.escape_port = PORT_W'(FLAP_PORT);
    entry.minimal[FLAP_PORT] = 1'b1;
    write_row(FLAP_ROW, 0, entry);
  endtask

  // Table-addressed traffic on every VC of every link port, half for the
  // steady port and half for the flapping one. The flapping port stops being
  // live 120 to 220 cycles after it was last live again, by a restart or by
  // clearing and setting its PORT_ENABLE bit. A head of the flapping row
  // that was not granted before the event is dropped at routing and counted,
  // and every other packet leaves on its own row.
  task automatic live_drop(input string label, input bit restart, input int unsigned events);
    localparam logic [31:0] ALL_ENABLED = 32'((64'd1 << NUM_PORTS) - 1);
    longint unsigned        event_cycle;
    int unsigned            recovery;
    int unsigned            recovery_max;
    int unsigned            on_flap;
    int unsigned            on_steady;
    int unsigned            lost_flap[NUM_PORTS];
    int unsigned            lost_other;
    int unsigned            cut;
    logic            [31:0] drops[NUM_PORTS];
    int unsigned            drop_total;
    int unsigned            done;
    logic            [15:0] none     [$];

    live_tables();
    model.flap_port = FLAP_PORT;
    traffic_on = 1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        live_stream(source, restart && source == FLAP_PORT);
      join_none
    end
    wait_cycles(500);

    // Events
    recovery_max = 0;
    done = 0;
    for (int n = 0; n < events; n++) begin
      wait_cycles(LIVE_GAP_MIN + $urandom % LIVE_GAP_SPAN);
      event_cycle = cycle;
      if (restart) begin
        apb.write(port_reg(FLAP_PORT, PORT_CTRL), PORT_CTRL_RESTART);
        wait_cycles(RESTART_CYCLES);
      end else begin
        apb.write(PORT_ENABLE, ALL_ENABLED & ~(32'd1 << FLAP_PORT));
        note($sformatf("%s: PORT_ENABLE bit %0d cleared by the write set up in cycle %0d", label,
                       FLAP_PORT, apb.last_setup_cycle));
        wait_cycles($urandom % ENABLE_OFF_SPAN);
        apb.write(PORT_ENABLE, ALL_ENABLED);
        note($sformatf("%s: PORT_ENABLE bit %0d set by the write set up in cycle %0d", label,
                       FLAP_PORT, apb.last_setup_cycle));
      end
      wait_port_live(FLAP_PORT, $sformatf("%s event %0d", label, n));
      recovery = int'(cycle - event_cycle);
      if (recovery > recovery_max) recovery_max = recovery;
      done++;
      if (error_count != 0) break;
    end
    recovered_cycle = cycle;
    note($sformatf("%s: %0d events done, port %0d live again", label, done, FLAP_PORT));

    wait_cycles(1000);
    stop_traffic();
    drain(label);
    check_delivery(label, lost_total);

    // Ledger
    on_flap = 0;
    on_steady = 0;
    lost_other = 0;
    cut = 0;
    for (int p = 0; p < NUM_PORTS; p++) lost_flap[p] = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.truncated) cut++;
      if (packet.delivered == 1 && !packet.truncated) begin
        if (packet.out_port == FLAP_PORT) on_flap++;
        else on_steady++;
      end else if (!packet.truncated) begin
        if (row_of(packet) == FLAP_ROW && !(restart && packet.source == FLAP_PORT))
          lost_flap[packet.source]++;
        else lost_other++;
      end
    end
    drop_total = 0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      apb.read(port_reg(p, DROP_NO_PORT), drops[p]);
      drop_total += drops[p];
    end
    $display("FIGURE small_%s_events %0d", label, done);
    $display("FIGURE small_%s_event_to_live_max_cycles %0d", label, recovery_max);
    $display("FIGURE small_%s_drop_no_port %0d", label, drop_total);
    $display("FIGURE small_%s_delivered_on_flap_port %0d", label, on_flap);
    $display(
        "SUMMARY %s: %0d packets sent, %0d delivered on port %0d and %0d on port %0d, %0d cut, %0d lost or cut while at risk, DROP_NO_PORT %0d",
        label, scoreboard.sent.size(), on_flap, FLAP_PORT, on_steady, STEADY_PORT, cut, lost_total,
        drop_total);
    if (on_flap == 0) fail($sformatf("%s: nothing left on port %0d", label, FLAP_PORT));
    if (drop_total == 0) fail($sformatf("%s: no head was dropped at routing", label));

    if (restart) begin
      logic [31:0] flushed;
      logic [31:0] closed;
      logic [31:0] truncated;
      int unsigned counted;
      int unsigned lost_inputs;
      apb.read(port_reg(FLAP_PORT, IN_FLUSH), flushed);
      apb.read(port_reg(FLAP_PORT, IN_LINK_CLOSE), closed);
      apb.read(port_reg(FLAP_PORT, LINK_REPLAY_TRUNCATED), truncated);
      counted = drop_total + flushed + closed + truncated + endpoint_replay_truncated[FLAP_PORT] +
          endpoint_tx_cut[FLAP_PORT] + endpoint_rx_close[FLAP_PORT];
      $display(
          "SUMMARY %s: IN_FLUSH %0d, IN_LINK_CLOSE %0d, LINK_REPLAY_TRUNCATED %0d at port %0d, endpoint %0d replay truncations, %0d cut sends, %0d closed receives",
          label, flushed, closed, truncated, FLAP_PORT, endpoint_replay_truncated[FLAP_PORT],
          endpoint_tx_cut[FLAP_PORT], endpoint_rx_close[FLAP_PORT]);
      if (lost_total > counted)
        fail($sformatf("%s: %0d packets lost or cut, %0d counted", label, lost_total, counted));

      // Other inputs lose a packet of the row at routing or in the replay
      // window of the restarted port only
      lost_inputs = 0;
      for (int p = 1; p < NUM_PORTS; p++) if (p != FLAP_PORT) lost_inputs += lost_flap[p];
      if (lost_inputs > drop_total - drops[FLAP_PORT] + truncated)
        fail($sformatf("%s: %0d packets of row %0d from other inputs lost, %0d counted", label,
                       lost_inputs, FLAP_ROW, drop_total - drops[FLAP_PORT] + truncated));

      // Only the restarted port flushes and truncates, and error end marks
      // leave on the outputs of the two rows
      for (int p = 1; p < NUM_PORTS; p++) begin
        foreach (LOSS_COUNTERS[k]) begin
          if (p == FLAP_PORT && LOSS_COUNTERS[k] inside {IN_FLUSH, IN_LINK_CLOSE,
                                                          LINK_REPLAY_TRUNCATED})
            continue;
          if ((p == FLAP_PORT || p == STEADY_PORT) && LOSS_COUNTERS[k] == OUT_ERROR_END) continue;
          apb.read_expect(port_reg(p, LOSS_COUNTERS[k]), 0, $sformatf(
                          "%s port %0d counter %02h", label, p, LOSS_COUNTERS[k]));
        end
      end
    end else begin
      // Nothing is flushed or cut, so each head dropped at routing is exactly
      // one packet of the row that never arrived
      if (cut != 0) fail($sformatf("%s: %0d packets cut", label, cut));
      if (lost_other != 0)
        fail($sformatf("%s: %0d packets lost that were not of row %0d", label, lost_other,
                       FLAP_ROW));
      for (int p = 1; p < NUM_PORTS; p++) begin
        int unsigned sent_here;
        if (drops[p] != lost_flap[p])
          fail($sformatf("%s: DROP_NO_PORT[%0d] is %0d, %0d packets of row %0d lost", label, p,
                         drops[p], lost_flap[p], FLAP_ROW));
        sent_here = 0;
        foreach (scoreboard.sent[i]) if (scoreboard.sent[i].source == p) sent_here++;
        apb.read_expect(port_reg(p, IN_PACKETS), sent_here, $sformatf("%s IN_PACKETS[%0d]", label,
                                                                      p));
        apb.read_expect(port_reg(p, OUT_PACKETS), scoreboard.packets_out[p], $sformatf(
                        "%s OUT_PACKETS[%0d]", label, p));
      end
      expect_quiet(label, none);
    end
    check_vc0_order(label);
  endtask

  // ---------------------------------------------------------------------------
  // VC0 hand-over at one output
  // ---------------------------------------------------------------------------

  bit              handover_watch = 0;
  bit              handover_after_tail;
  int unsigned     handover_gap;
  int unsigned     handover_gap_control;
  int unsigned     handover_cycles;
  int unsigned     handover_flits;
  int unsigned     handover_count;
  int unsigned     handover_idle;
  int unsigned     handover_idle_cycles;
  int unsigned     handover_peer_most;
  int unsigned     handover_last_id;
  longint unsigned handover_tail_cycle;

  // A cycle between a VC0 tail and the next VC0 head that carries no word,
  // or a null word, has no flit and no control word in it
  always @(posedge clk) begin
    link_word_t word;
    bit         carried;
    if (handover_watch) begin
      word = link_tx_word[HANDOVER_PORT];
      carried = link_tx_valid[HANDOVER_PORT] && word.kind != KIND_NULL;
      handover_cycles++;
      if (endpoint_buffered[HANDOVER_PORT][VC_CONTROL] > handover_peer_most)
        handover_peer_most = endpoint_buffered[HANDOVER_PORT][VC_CONTROL];
      if (!carried && handover_after_tail) handover_gap++;
      if (carried && word.kind == KIND_CONTROL && handover_after_tail) handover_gap_control++;
      if (carried && word.kind != KIND_CONTROL) begin
        handover_flits++;
        if (word.vc == VC_W'(VC_CONTROL) && word.kind inside {KIND_HEAD, KIND_SINGLE}) begin
          if (handover_after_tail) begin
            handover_count++;
            if (handover_gap != 0) begin
              handover_idle++;
              handover_idle_cycles += handover_gap;
              if (handover_idle <= HANDOVER_SHOWN)
                note($sformatf(
                     "handover: port %0d, tail of %s in cycle %0d, head of %s in cycle %0d, %0d idle and %0d control cycles between",
                     HANDOVER_PORT, packet_name(handover_last_id), handover_tail_cycle,
                     packet_name(32'(word.payload[31:0])), cycle, handover_gap,
                     handover_gap_control));
            end
          end
          handover_after_tail = 0;
        end
        if (word.vc == VC_W'(VC_CONTROL) && word.kind inside {KIND_TAIL, KIND_SINGLE}) begin
          handover_after_tail = 1;
          handover_gap = 0;
          handover_gap_control = 0;
          handover_tail_cycle = cycle;
          handover_last_id = word.kind == KIND_SINGLE ? 32'(word.payload[31:0]) :
              32'(word.payload[63:32]);
        end
      end
    end
  end

  function automatic string packet_name(input int unsigned id);
    if (!scoreboard.packets.exists(id)) return $sformatf("unknown packet %08h", id);
    return $sformatf("packet %08h from port %0d", id, scoreboard.packets[id].source);
  endfunction

  // Four VC0 packets of 1 to 8 flits queued at every other link port
  task automatic handover_stream(input int unsigned source);
    while (traffic_on) begin
      while (queued_packets(source, VC_CONTROL) < HANDOVER_QUEUED)
        send(make_packet(source, VC_CONTROL,
                         logical_header(0, 0, 12'(HANDOVER_ROW), 16'($urandom)),
                         1 + $urandom % 8));
      @(posedge clk);
    end
  endtask

  // Every other link port sends VC0 to one row whose VC0 port is the
  // measured output, and the endpoint there returns each credit at once.
  // Output VC0 must pass from packet to packet with only control words
  // between a tail and the next head.
  task automatic test_vc0_handover_idle();
    route_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(HANDOVER_PORT);
    entry.escape_port = PORT_W'(HANDOVER_PORT);
    entry.minimal[HANDOVER_PORT] = 1'b1;
    write_row(HANDOVER_ROW, 0, entry);

    traffic_on = 1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (p == HANDOVER_PORT) continue;
      fork
        automatic int unsigned source = p;
        handover_stream(source);
      join_none
    end
    wait_cycles(HANDOVER_WARMUP);

    // Measurement window
    handover_after_tail = 0;
    handover_gap = 0;
    handover_gap_control = 0;
    handover_cycles = 0;
    handover_flits = 0;
    handover_count = 0;
    handover_idle = 0;
    handover_idle_cycles = 0;
    handover_peer_most = 0;
    handover_watch = 1;
    wait_cycles(HANDOVER_WINDOW);
    handover_watch = 0;

    stop_traffic();
    drain("vc0_handover_idle");
    check_delivery("vc0_handover_idle", lost_total);
    if (lost_total != 0) fail($sformatf("vc0_handover_idle: %0d packets lost", lost_total));
    check_counters("vc0_handover_idle", 1);

    $display("FIGURE small_vc0_handover_count %0d", handover_count);
    $display("FIGURE small_vc0_handover_idle %0d", handover_idle);
    $display("FIGURE small_vc0_handover_idle_cycles %0d", handover_idle_cycles);
    $display("FIGURE small_vc0_handover_flit_share %0.3f",
             real'(handover_flits) / real'(handover_cycles));
    $display("FIGURE small_vc0_handover_peer_most_held %0d", handover_peer_most);
    if (handover_count == 0) fail("vc0_handover_idle: no hand-over seen");
    if (handover_idle != 0)
      fail($sformatf(
           "vc0_handover_idle: %0d of %0d hand-overs at port %0d had idle cycles, %0d in all",
           handover_idle, handover_count, HANDOVER_PORT, handover_idle_cycles));
  endtask

  `HMK_TOP_TEST("top_live_drop_restart", live_drop("live_drop_restart", 1, 100))
  `HMK_TOP_TEST("top_live_drop_enable", live_drop("live_drop_enable", 0, 160))
  `HMK_TOP_TEST("top_vc0_handover_idle", test_vc0_handover_idle())
