// =============================================================================
// hmk_top_guard_tests.svh
// Reset, flush, hold, epoch counter and link rule tests
// =============================================================================

  // One flop of one synchronizer copy inverted until the next edge rewrites it
  `define HMK_FLIP_SYNC(path, copy, stage) \
    case (copy) \
      0: if (stage < 2) path.g_copy[0].u_sync.stage_q[stage] = ~path.g_copy[0].u_sync.stage_q[stage]; \
         else path.g_copy[0].filter_q = ~path.g_copy[0].filter_q; \
      1: if (stage < 2) path.g_copy[1].u_sync.stage_q[stage] = ~path.g_copy[1].u_sync.stage_q[stage]; \
         else path.g_copy[1].filter_q = ~path.g_copy[1].filter_q; \
      default: if (stage < 2) path.g_copy[2].u_sync.stage_q[stage] = ~path.g_copy[2].u_sync.stage_q[stage]; \
         else path.g_copy[2].filter_q = ~path.g_copy[2].filter_q; \
    endcase

  // ---------------------------------------------------------------------------
  // Reset synchronizer upsets
  // ---------------------------------------------------------------------------

  // Each flop of the core and APB synchronizers, and each copy of a core
  // reset leaf, is flipped once under traffic and APB reads. No packet may be
  // lost, no counter cleared and no register returned to its reset value.
  task automatic test_reset_upset();
    localparam int unsigned COPIES = 3;
    localparam int unsigned STAGES = 3;
    int unsigned     flips;
    logic     [31:0] value;
    // Static, because the simulator gives a forked process its own copy of
    // the automatic variables it reads
    static int unsigned core_low;
    static int unsigned apb_low;
    static bit          watching;
    static bit          reads_on;
    static bit          reads_done;

    program_tables();
    apb.write(NONMINIMAL_BIAS, 32'd3);
    start_background();
    wait_cycles(1000);

    // Internal resets watched directly, and APB reads throughout
    core_low = 0;
    apb_low  = 0;
    watching = 1;
    fork
      while (watching) begin
        @(posedge clk);
        #1;
        if (dut.core_copy_rst_n !== '1 || `HMK_CORE_LEAF_OUT !== '1) core_low++;
        if (dut.apb_rst_n !== 1'b1) apb_low++;
      end
    join_none
    reads_on   = 1;
    reads_done = 0;
    fork
      begin
        while (reads_on) begin
          apb.read_expect(NONMINIMAL_BIAS, 32'd3, "reset_upset NONMINIMAL_BIAS");
          wait_cycles(5 + $urandom % 20);
        end
        reads_done = 1;
      end
    join_none

    flips = 0;
    for (int sync = 0; sync < 2; sync++) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          @(negedge clk);
          if (sync == 0) begin
            `HMK_FLIP_SYNC(dut.u_core_rst_sync, copy, stage)
          end else begin
            `HMK_FLIP_SYNC(dut.u_apb_rst_sync, copy, stage)
          end
          flips++;
          wait_cycles(40 + $urandom % 40);
          note($sformatf("reset_upset: synchronizer %0d copy %0d stage %0d flipped, %0d and %0d cycles of reset seen",
                         sync, copy, stage, core_low, apb_low));
        end
      end
    end
    // Leaves of port 1, of the switch core and of hmk_mgmt
    for (int copy = 0; copy < COPIES; copy++) begin
      @(negedge clk);
      case (copy)
        0: `HMK_CORE_LEAF_COPY(`HMK_PORT_LEAF(1), 0) = ~`HMK_CORE_LEAF_COPY(`HMK_PORT_LEAF(1), 0);
        1: `HMK_CORE_LEAF_COPY(`HMK_SWITCH_LEAF, 1) = ~`HMK_CORE_LEAF_COPY(`HMK_SWITCH_LEAF, 1);
        default: `HMK_CORE_LEAF_COPY(`HMK_MGMT_LEAF, 2) = ~`HMK_CORE_LEAF_COPY(`HMK_MGMT_LEAF, 2);
      endcase
      flips++;
      wait_cycles(40 + $urandom % 40);
      note($sformatf("reset_upset: core leaf copy %0d flipped, %0d cycles of core reset seen",
                     copy, core_low));
    end
    reads_on = 0;
    while (!reads_done) @(posedge clk);
    wait_cycles(10);
    watching = 0;
    note("reset_upset: flips done");

    traffic_on = 0;
    drain("reset_upset");
    check_delivery("reset_upset", lost_total);
    apb.read(VOTE_CORRECTED, value);
    $display("SUMMARY reset_upset: %0d reset flops flipped, core reset low %0d cycles, APB reset low %0d cycles, %0d packets lost, VOTE_CORRECTED %0d",
             flips, core_low, apb_low, lost_total, value);
    $display("FIGURE reset_upset_reset_cycles %0d", core_low + apb_low);
    if (core_low != 0) fail($sformatf("reset_upset: core reset low for %0d cycles", core_low));
    if (apb_low != 0) fail($sformatf("reset_upset: APB reset low for %0d cycles", apb_low));
    if (lost_total != 0) fail($sformatf("reset_upset: %0d packets lost", lost_total));
    apb.read_expect(NONMINIMAL_BIAS, 32'd3, "reset_upset NONMINIMAL_BIAS after the flips");
    check_counters("reset_upset", 1);
    credit_probe(1, 4, "reset_upset");
  endtask

  // ---------------------------------------------------------------------------
  // Flush that only closes a packet
  // ---------------------------------------------------------------------------

  // Port 1 sends one long packet to port 2 while port 3 sends short VC0
  // packets to port 2, which take about half of its cycles. The packet then
  // leaves at about half rate once its head has gone, so its later flits are
  // stored. Once its head has left the router, two bits are flipped in every
  // free-list word of port 1, and the next slot read flushes the port. The
  // flush closes the packet and discards nothing, and FLUSH must still be
  // raised.
  task automatic test_flush_close();
    localparam int unsigned PORT = 1;
    localparam int unsigned TARGET = 2;
    localparam int unsigned STREAM = 3;
    localparam int unsigned POINTER_SPAN = 2 * INBUF_SLOTS;
    hmk_top_packet   packet;
    int unsigned     listed;
    int unsigned     waited;
    logic     [31:0] value;
    logic     [31:0] flushed;
    logic     [31:0] closed;

    program_tables();

    // Stored flits through port 1 leave words in its free list
    for (int n = 0; n < 12; n++) begin
      send(make_packet(STREAM, VC_ADAPTIVE_B, hop_to(TARGET), 32));
      send(make_packet(PORT, VC_ADAPTIVE_A, hop_to(TARGET), 32));
    end
    drain("flush_close fill");
    listed = (32'(dut.g_input[PORT].u_inbuf.u_alloc.state_q.write_pointer) + POINTER_SPAN
              - 32'(dut.g_input[PORT].u_inbuf.u_alloc.state_q.read_pointer)) % POINTER_SPAN;
    $display("FIGURE flush_close_free_list_words %0d", listed);
    if (listed < 8) fail($sformatf("flush_close: free list holds %0d words, 8 needed", listed));

    // The competing VC0 packets, then the packet. A bulk stream would keep
    // the head back until its own packet ends, and by then the whole packet
    // may have arrived.
    fork
      for (int n = 0; n < 40; n++) begin
        send(make_packet(STREAM, VC_CONTROL, hop_to(TARGET), 4));
        wait_cycles(8);
      end
    join_none
    wait_cycles(100);
    apb.write(IRQ_STATUS, 32'h7F);
    arm_tracker(PORT);
    risk_port = PORT;
    packet = make_packet(PORT, VC_ADAPTIVE_A, hop_to(TARGET), 32);
    send(packet);
    waited = 0;
    while (packet.tx_head_cycle == NO_CYCLE && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (packet.tx_head_cycle == NO_CYCLE) begin
      fail("flush_close: head never left");
      return;
    end
    @(negedge clk);
    for (int i = 0; i < INBUF_SLOTS; i++)
      dut.g_input[PORT].u_inbuf.u_alloc.u_free_ram.g_array.mem[i][1:0] =
          ~dut.g_input[PORT].u_inbuf.u_alloc.u_free_ram.g_array.mem[i][1:0];

    wait_cycles(2000);
    wait_links_up("flush_close");
    recovered_cycle = cycle;
    risk_port = -2;
    drain("flush_close");
    check_delivery("flush_close", lost_total);

    apb.read(port_reg(PORT, IN_FLUSH), flushed);
    apb.read(port_reg(PORT, IN_LINK_CLOSE), closed);
    apb.read(IRQ_STATUS, value);
    $display("SUMMARY flush_close: head left in cycle %0d, port retrained in cycle %0d, IN_FLUSH %0d, IN_LINK_CLOSE %0d, IRQ_STATUS %08h, packet %s",
             packet.tx_head_cycle, track_death_cycle[SIDE_ROUTER][PORT], flushed, closed, value,
             packet.truncated ? "cut" : (packet.delivered != 0 ? "delivered" : "lost"));
    if (closed != 1 || flushed != 0)
      fail($sformatf("flush_close: IN_FLUSH %0d and IN_LINK_CLOSE %0d, expected 0 and 1", flushed,
                     closed));
    if (!value[IRQ_BIT_FLUSH]) fail($sformatf("flush_close: IRQ_STATUS %08h without FLUSH", value));
    if (!packet.truncated) fail("flush_close: the open packet was not cut");
    if (lost_total > 1) fail($sformatf("flush_close: %0d packets lost", lost_total));
  endtask

  // ---------------------------------------------------------------------------
  // VC0 hold at an edge port
  // ---------------------------------------------------------------------------

  // Port 1 stamps. While VC0_HOLD is set, its table-addressed VC0 packets
  // wait before their lookup, with a path-addressed VC0 packet queued behind
  // them, for three packet timeouts, and none is cut. Path-addressed VC0 from
  // port 2, VC1 from port 1 and table-addressed VC0 from port 4, which does
  // not stamp, go on during the hold.
  task automatic test_hold_timer();
    localparam int unsigned EDGE = 1;
    localparam int unsigned PATH_SOURCE = 2;
    localparam int unsigned INNER = 4;
    localparam int unsigned TARGET = 3;
    localparam int unsigned ROW = 20;
    localparam int unsigned HOLD_CYCLES = 3 * (TIMEOUT_CYCLES + TIMEOUT_RESOLUTION);
    route_entry_t           entry;
    hmk_top_packet          held    [$];
    hmk_top_packet          passing [$];
    longint unsigned        released;
    longint unsigned        first_out;
    int unsigned            truncations;
    logic            [15:0] none    [$];

    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(TARGET);
    entry.escape_port = PORT_W'(TARGET);
    entry.minimal[TARGET] = 1'b1;
    write_row(ROW, 0, entry);
    write_row(ROW, 1, entry);
    apb.write(EDGE_PORT, 32'(1) << EDGE);
    model.edge_port = '0;
    model.edge_port[EDGE] = 1'b1;
    apb.write(VC0_HOLD, 32'h1);
    wait_cycles(10);

    for (int n = 0; n < 4; n++)
      held.push_back(make_packet(EDGE, VC_CONTROL, logical_header(0, 0, 12'(ROW), 16'(n)), 8));
    held.push_back(make_packet(EDGE, VC_CONTROL, hop_to(TARGET), 4));
    for (int n = 0; n < 4; n++) begin
      passing.push_back(make_packet(PATH_SOURCE, VC_CONTROL, hop_to(TARGET), 8));
      passing.push_back(make_packet(EDGE, VC_ESCAPE, logical_header(0, 0, 12'(ROW), 16'(n)), 8));
      passing.push_back(make_packet(INNER, VC_CONTROL, logical_header(0, 0, 12'(ROW), 16'(n)), 8));
    end
    foreach (held[n]) send(held[n]);
    foreach (passing[n]) send(passing[n]);
    wait_cycles(HOLD_CYCLES);

    foreach (held[n])
      if (held[n].tx_head_cycle != NO_CYCLE)
        fail($sformatf("hold_timer: %s left in cycle %0d under the hold", held[n].describe(),
                       held[n].tx_head_cycle));
    foreach (passing[n])
      if (passing[n].delivered != 1)
        fail($sformatf("hold_timer: %s not delivered under the hold", passing[n].describe()));
    read_sum(IN_TRUNCATION, -1, truncations);
    if (truncations != 0)
      fail($sformatf("hold_timer: %0d packets cut under the hold", truncations));

    released = cycle;
    apb.write(VC0_HOLD, 32'h0);
    drain("hold_timer");
    check_delivery("hold_timer", lost_total);
    if (lost_total != 0) fail($sformatf("hold_timer: %0d packets lost", lost_total));
    first_out = NO_CYCLE;
    foreach (held[n]) begin
      if (held[n].delivered != 1 || held[n].truncated) continue;
      if (held[n].tx_head_cycle < first_out) first_out = held[n].tx_head_cycle;
      if (n != 0 && held[n].tx_head_cycle < held[n-1].tx_head_cycle)
        fail($sformatf("hold_timer: %s left before the packet ahead of it", held[n].describe()));
    end
    if (first_out != NO_CYCLE)
      $display("FIGURE small_hold_timer_release_to_head_cycles %0d", first_out - released);
    $display("FIGURE small_hold_timer_held_cycles %0d", released - held[0].queued_cycle);
    check_vc0_order("hold_timer");
    expect_quiet("hold_timer", none);
    check_counters("hold_timer", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Epoch counters of one router
  // ---------------------------------------------------------------------------

  // Ports 1 to 4 stamp and ports 5 to 7 do not. Table-addressed traffic with
  // routing drops runs on epoch 0, drains, and runs again on epoch 1. A packet
  // from a stamping port counts as stamped when it is not dropped at routing.
  // A packet counts as left when its tail is sent on a stamping port, or when
  // it came in on another port and is dropped at routing. Each epoch counter
  // must equal the count of the reference model.
  task automatic test_epoch_balance();
    localparam int unsigned EDGES = 32'h1E;
    int unsigned     stamped    [2][2];
    int unsigned     left       [2][2];
    int unsigned     inner_drops;
    int unsigned     edge_to_inner;

    program_tables();
    apb.write(EDGE_PORT, EDGES);
    model.edge_port = NUM_PORTS'(EDGES);
    for (int epoch = 0; epoch < 2; epoch++) begin
      apb.write(ACTIVE_EPOCH, 32'(epoch));
      model.active_epoch = 1'(epoch);
      random_traffic(MIX_TABLE, 80, 1, 30);
      drain($sformatf("epoch_balance epoch %0d", epoch));
    end
    check_delivery("epoch_balance", lost_total);
    if (lost_total != 0) fail($sformatf("epoch_balance: %0d packets lost", lost_total));

    for (int e = 0; e < 2; e++)
      for (int c = 0; c < 2; c++) begin
        stamped[e][c] = 0;
        left[e][c] = 0;
      end
    inner_drops = 0;
    edge_to_inner = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      bit            edge_in;
      int unsigned   epoch;
      packet = scoreboard.sent[i];
      if (packet.data[0][32+H_PATH]) continue;
      edge_in = EDGES[packet.source];
      if (packet.fate == FATE_DELIVER) begin
        if (packet.delivered != 1 || packet.legal_header.size() == 0) continue;
        epoch = packet.legal_header[0][H_EPOCH];
        if (edge_in) begin
          stamped[epoch][1]++;
          if (packet.vc == VC_CONTROL) stamped[epoch][0]++;
        end
        if (EDGES[packet.out_port]) begin
          left[epoch][1]++;
          if (packet.vc == VC_CONTROL) left[epoch][0]++;
        end else if (edge_in) begin
          edge_to_inner++;
        end
      end else if (!edge_in) begin
        inner_drops++;
        epoch = packet.data[0][32+H_EPOCH];
        left[epoch][1]++;
        if (packet.vc == VC_CONTROL) left[epoch][0]++;
      end
    end

    for (int e = 0; e < 2; e++) begin
      apb.read_expect(epoch_counter(e, EC_STAMPED_VC0), stamped[e][0],
                      $sformatf("epoch_balance STAMPED_VC0[%0d]", e));
      apb.read_expect(epoch_counter(e, EC_STAMPED_ALL), stamped[e][1],
                      $sformatf("epoch_balance STAMPED_ALL[%0d]", e));
      apb.read_expect(epoch_counter(e, EC_LEFT_VC0), left[e][0],
                      $sformatf("epoch_balance LEFT_VC0[%0d]", e));
      apb.read_expect(epoch_counter(e, EC_LEFT_ALL), left[e][1],
                      $sformatf("epoch_balance LEFT_ALL[%0d]", e));
      $display("SUMMARY epoch_balance: epoch %0d stamped %0d (VC0 %0d), left %0d (VC0 %0d)", e,
               stamped[e][1], stamped[e][0], left[e][1], left[e][0]);
    end
    $display("FIGURE small_epoch_balance_inner_drops %0d", inner_drops);
    $display("FIGURE small_epoch_balance_edge_to_inner %0d", edge_to_inner);
    if (stamped[0][0] == 0 || stamped[1][0] == 0 || inner_drops == 0 || edge_to_inner == 0)
      fail("epoch_balance: traffic did not reach every case of the rule");
    check_counters("epoch_balance", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Control word spacing
  // ---------------------------------------------------------------------------

  // Gaps between control words sent by the router, on links that stay up. A
  // gap is quiet when no other word crossed the link either way during it.
  // A data word received shortly before a gap opens still moves the expected
  // number inside it, so such a gap is not counted as quiet.
  localparam int unsigned HEARTBEAT_RX_MARGIN = 8;
  localparam int unsigned HEARTBEAT_SPACING = DEFAULT_HEARTBEAT_PERIOD / 2;

  longint unsigned heartbeat_last   [NUM_PORTS];
  bit              heartbeat_busy   [NUM_PORTS];
  longint unsigned heartbeat_rx     [NUM_PORTS];
  int unsigned     heartbeat_worst  [NUM_PORTS];
  int unsigned     heartbeat_quiet  [NUM_PORTS];
  int unsigned     heartbeat_odd    [NUM_PORTS];
  int unsigned     heartbeat_histo  [DEFAULT_HEARTBEAT_PERIOD + 2];
  bit              heartbeat_on;

  initial heartbeat_on = 0;

  always @(posedge clk) begin
    if (heartbeat_on)
      for (int p = 1; p < NUM_PORTS; p++) begin
        link_word_t  tx_word;
        link_word_t  rx_word;
        int unsigned gap;
        tx_word = link_tx_word[p];
        rx_word = link_rx_word[p];
        if (link_rx_valid[p] && rx_word.kind != KIND_CONTROL) heartbeat_rx[p] = cycle;
        if (!link_tx_valid[p]) continue;
        if (tx_word.kind != KIND_CONTROL) begin
          heartbeat_busy[p] = 1;
          continue;
        end
        if (heartbeat_last[p] != NO_CYCLE) begin
          gap = int'(cycle - heartbeat_last[p]);
          if (gap > heartbeat_worst[p]) heartbeat_worst[p] = gap;
          if (!heartbeat_busy[p] &&
              (heartbeat_rx[p] == NO_CYCLE || heartbeat_rx[p] + HEARTBEAT_RX_MARGIN < heartbeat_last[p])) begin
            heartbeat_quiet[p]++;
            heartbeat_histo[gap > DEFAULT_HEARTBEAT_PERIOD ? DEFAULT_HEARTBEAT_PERIOD + 1 : gap]++;
            if (gap + 1 < HEARTBEAT_SPACING || gap > HEARTBEAT_SPACING)
              heartbeat_odd[p]++;
          end
        end
        heartbeat_last[p] = cycle;
        heartbeat_busy[p] = 0;
      end
  end

  // Under traffic with backpressure a control word follows the one before it
  // within half a heartbeat period. On a quiet link the gap is half the
  // period less one cycle, or half the period for a word held for a coming
  // flit.
  task automatic test_heartbeat_gap();
    localparam int unsigned IDLE_CYCLES = 3000;
    int unsigned worst;
    int unsigned quiet;
    int unsigned odd;

    program_tables();
    for (int p = 0; p < NUM_PORTS; p++) begin
      heartbeat_last[p] = NO_CYCLE;
      heartbeat_busy[p] = 0;
      heartbeat_rx[p] = NO_CYCLE;
      heartbeat_worst[p] = 0;
      heartbeat_quiet[p] = 0;
      heartbeat_odd[p] = 0;
    end
    foreach (heartbeat_histo[gap]) heartbeat_histo[gap] = 0;
    heartbeat_on = 1;
    for (int round = 0; round < 2; round++) begin
      random_traffic(MIX_BOTH, 120, 0, 60);
      drain($sformatf("heartbeat_gap round %0d", round));
      wait_cycles(IDLE_CYCLES);
    end
    heartbeat_on = 0;
    for (int p = 1; p < NUM_PORTS; p++)
      if (heartbeat_last[p] != NO_CYCLE && cycle - heartbeat_last[p] > HEARTBEAT_SPACING)
        fail($sformatf("heartbeat_gap: port %0d silent for %0d cycles at the end", p,
                       cycle - heartbeat_last[p]));

    // Both bounds of a quiet gap, and enough quiet gaps to judge them
    worst = 0;
    quiet = 0;
    odd = 0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (heartbeat_worst[p] > worst) worst = heartbeat_worst[p];
      quiet += heartbeat_quiet[p];
      odd += heartbeat_odd[p];
      if (heartbeat_worst[p] > HEARTBEAT_SPACING)
        fail($sformatf("heartbeat_gap: port %0d sent no control word for %0d cycles", p,
                       heartbeat_worst[p]));
      if (heartbeat_quiet[p] < IDLE_CYCLES / HEARTBEAT_SPACING)
        fail($sformatf("heartbeat_gap: port %0d had only %0d quiet gaps", p, heartbeat_quiet[p]));
      if (heartbeat_odd[p] != 0)
        fail($sformatf("heartbeat_gap: port %0d had %0d quiet gaps outside %0d to %0d cycles", p,
                       heartbeat_odd[p], HEARTBEAT_SPACING - 1, HEARTBEAT_SPACING));
      apb.read_expect(port_reg(p, LINK_RETRAIN), 0, $sformatf("heartbeat_gap LINK_RETRAIN[%0d]", p));
    end
    foreach (heartbeat_histo[gap])
      if (heartbeat_histo[gap] != 0)
        $display("SUMMARY heartbeat_gap: %0d quiet gaps of %0d%s cycles", heartbeat_histo[gap], gap,
                 gap > DEFAULT_HEARTBEAT_PERIOD ? " or more" : "");
    $display("FIGURE small_heartbeat_gap_max_cycles %0d", worst);
    $display("FIGURE small_heartbeat_gap_quiet_gaps %0d", quiet);
    $display("FIGURE small_heartbeat_gap_quiet_outside_bounds %0d", odd);
    check_delivery("heartbeat_gap", lost_total);
    if (lost_total != 0) fail($sformatf("heartbeat_gap: %0d packets lost", lost_total));
    check_counters("heartbeat_gap", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Expected number of a receiver
  // ---------------------------------------------------------------------------

  // Receive check model value of each port over the last cycles
  localparam int unsigned EXPECTED_HISTORY = 64;
  int unsigned expected_seen[NUM_PORTS][EXPECTED_HISTORY];

  always @(posedge clk)
    for (int p = 1; p < NUM_PORTS; p++)
      expected_seen[p][cycle % EXPECTED_HISTORY] = rx_expected[p];

  // Sequence number of the last data word at the router pins, found from
  // its CRC-8, whose context is unique for an unaltered word
  int unsigned last_rx_seq[NUM_PORTS];

  always @(posedge clk)
    for (int p = 1; p < NUM_PORTS; p++) begin
      link_word_t word;
      word = link_rx_word[p];
      if (link_rx_valid[p] && word.kind <= KIND_ERROR)
        last_rx_seq[p] = context_of_crc[word.crc ^ crc8(8'h00, word[LINK_BODY_W-1:0])];
    end

  // LINK_REPLAY_UNKNOWN bits 15:8 against the model values around the read
  task automatic read_expected(input int unsigned port, input string label,
                               output bit matched, output logic [31:0] value);
    longint unsigned setup;
    apb.read(port_reg(port, LINK_REPLAY_UNKNOWN), value);
    setup = apb.last_setup_cycle;
    matched = 0;
    for (longint unsigned c = setup - 4; c <= setup + APB_WAIT_STATES + 2; c++)
      if (value[15:8] == 8'(expected_seen[port][c % EXPECTED_HISTORY])) matched = 1;
    if (!matched)
      fail($sformatf("%s: LINK_REPLAY_UNKNOWN[%0d] expected number %0d, model %0d", label, port,
                     value[15:8], expected_seen[port][setup % EXPECTED_HISTORY]));
  endtask

  // The expected number of the router receiver reads in LINK_REPLAY_UNKNOWN
  // bits 15:8 under traffic and at rest, and it stays there while the link
  // of port 7 is dead, beside the packets of the dead side's replay window
  task automatic test_replay_expected();
    localparam int unsigned PORT = 7;
    localparam int unsigned READS = 120;
    longint unsigned cut;
    longint unsigned masked;
    logic     [31:0] value;
    bit              matched;
    int unsigned     misses;
    int unsigned     frozen;
    int unsigned     peer_expected;
    int unsigned     resolved;
    int unsigned     span;
    logic     [31:0] truncated_before;
    logic     [31:0] truncated_after;
    logic     [31:0] unresolved_before;
    logic     [31:0] unresolved_after;
    logic     [ 3:0] generation_up;
    logic     [ 3:0] generation;
    logic     [ 3:0] generation_step;

    program_tables();
    rx_model_on = 1;
    background_except(0);
    wait_cycles(500);
    misses = 0;
    for (int n = 0; n < READS; n++) begin
      read_expected(1 + $urandom % LINKS, "replay_expected traffic", matched, value);
      if (!matched) misses++;
      wait_cycles(10 + $urandom % 30);
    end
    $display("FIGURE small_replay_expected_reads_under_traffic %0d", READS);
    $display("FIGURE small_replay_expected_misses_under_traffic %0d", misses);

    // Death of port 7 under traffic
    apb.read(port_reg(PORT, LINK_REPLAY_UNKNOWN), value);
    generation_up = value[23:20];
    arm_tracker(PORT);
    risk_port = PORT;
    scoreboard.mark_at_risk(PORT);
    model.flap_port = PORT;
    cut = cycle;
    serdes_cut[0][PORT] = 1;
    serdes_cut[1][PORT] = 1;
    wait_masked(PORT, cut, "small_replay_expected", masked);
    model.link_up[PORT] = 0;
    wait_cycles(MASK_CYCLES);
    masked_port = PORT;
    while (track_death_cycle[SIDE_ROUTER][PORT] == NO_CYCLE && cycle < cut + 2 * DEATH_CYCLES)
      @(posedge clk);
    while (cycle < track_death_cycle[SIDE_ROUTER][PORT] + WALK_CYCLES) @(posedge clk);
    frozen = rx_expected[PORT];
    for (int n = 0; n < 5; n++) begin
      apb.read(port_reg(PORT, LINK_REPLAY_UNKNOWN), value);
      if (value[15:8] != 8'(frozen) || value[7:0] != replay_set[SIDE_ROUTER][PORT].size())
        fail($sformatf(
             "replay_expected: LINK_REPLAY_UNKNOWN[%0d] %04h while dead, expected number %0d and %0d packets",
             PORT, value[15:0], frozen, replay_set[SIDE_ROUTER][PORT].size()));
      wait_cycles(400);
    end
    $display("FIGURE small_replay_expected_dead_window_packets %0d",
             replay_set[SIDE_ROUTER][PORT].size());

    // Generation steps once when the link leaves up and once at the death
    // decision, and the two may fall in one cycle
    generation = value[23:20];
    generation_step = generation - generation_up;
    $display("SUMMARY replay_expected: port %0d window generation %0d while up, %0d while dead",
             PORT, generation_up, generation);
    if (generation_step != 1 && generation_step != 2)
      fail($sformatf("replay_expected: window generation %0d while up, %0d while dead",
                     generation_up, generation));

    // Resolve the dead window with the endpoint's expected number, as the
    // flight computer does after reading it over another path
    peer_expected = gen_link[PORT].endpoint.link.rx_expected;
    span = (death_next[SIDE_ROUTER][PORT] - death_acked[SIDE_ROUTER][PORT] + SEQ_SPACE) % SEQ_SPACE;
    if ((peer_expected - death_acked[SIDE_ROUTER][PORT] + SEQ_SPACE) % SEQ_SPACE > span)
      fail($sformatf("replay_expected: endpoint expects %0d, outside the router window", peer_expected));
    resolved = 0;
    for (int unsigned seq = peer_expected; seq != death_next[SIDE_ROUTER][PORT];
         seq = (seq + 1) % SEQ_SPACE) begin
      int unsigned id;
      id = track_word_id[SIDE_ROUTER][PORT][seq];
      if (id != 0 && track_word_head[SIDE_ROUTER][PORT][seq] &&
          !cut_between(SIDE_ROUTER, PORT, seq, death_next[SIDE_ROUTER][PORT], id))
        resolved++;
    end
    apb.read(port_reg(PORT, LINK_REPLAY_TRUNCATED), truncated_before);
    apb.read(port_reg(PORT, LINK_REPLAY_UNRESOLVED), unresolved_before);

    // Delayed write of the generation before the death
    apb.write(port_reg(PORT, LINK_REPLAY_UNKNOWN),
              (32'(generation_up) << 20) | 32'h0001_0000 | (32'(peer_expected) << 8));
    wait_cycles(WALK_CYCLES + 8);
    apb.read(port_reg(PORT, LINK_REPLAY_UNKNOWN), value);
    apb.read(port_reg(PORT, LINK_REPLAY_TRUNCATED), truncated_after);
    apb.read(port_reg(PORT, LINK_REPLAY_UNRESOLVED), unresolved_after);
    if (value[23:20] != generation || value[7:0] != replay_set[SIDE_ROUTER][PORT].size() ||
        truncated_after != truncated_before || unresolved_after != unresolved_before)
      fail($sformatf(
           "replay_expected: write of generation %0d taken at generation %0d, %06h, %0d truncated, %0d unresolved",
           generation_up, generation, value[23:0], truncated_after - truncated_before,
           unresolved_after - unresolved_before));

    // Write of the generation read while dead
    $display("SUMMARY replay_expected: resolve write quotes generation %0d and expected number %0d",
             generation, peer_expected);
    apb.write(port_reg(PORT, LINK_REPLAY_UNKNOWN),
              (32'(generation) << 20) | 32'h0001_0000 | (32'(peer_expected) << 8));
    wait_cycles(WALK_CYCLES + 8);
    apb.read(port_reg(PORT, LINK_REPLAY_UNKNOWN), value);
    apb.read(port_reg(PORT, LINK_REPLAY_TRUNCATED), truncated_after);
    if (value[7:0] != 0 || value[15:8] != 8'(frozen))
      fail($sformatf("replay_expected: LINK_REPLAY_UNKNOWN[%0d] %04h after the resolve write",
                     PORT, value[15:0]));
    if (truncated_after - truncated_before != resolved)
      fail($sformatf("replay_expected: resolve write counted %0d truncated, expected %0d",
                     truncated_after - truncated_before, resolved));
    $display("FIGURE small_replay_expected_resolved_truncated %0d of %0d", resolved,
             replay_set[SIDE_ROUTER][PORT].size());

    restore_link(PORT, "replay_expected restore");
    wait_cycles(1500);
    stop_traffic();
    model.flap_port = -1;
    drain("replay_expected");
    check_delivery("replay_expected", lost_total);
    // At rest on an error-free link the last data word the endpoint sent was
    // accepted, so the receiver expects the number after it. The receive
    // check model is not used here, because it does not follow the data
    // words that a side still in training ignores after a lost-state
    // bring-up.
    $display("SUMMARY replay_expected: port %0d expected %0d while dead, %0d at rest", PORT, frozen,
             (last_rx_seq[PORT] + 1) % SEQ_SPACE);
    for (int p = 1; p < NUM_PORTS; p++) begin
      apb.read(port_reg(p, LINK_REPLAY_UNKNOWN), value);
      if (value[15:8] != 8'(last_rx_seq[p] + 1) || value[7:0] != 0)
        fail($sformatf("replay_expected: LINK_REPLAY_UNKNOWN[%0d] %04h at rest, expected number %0d",
                       p, value[15:0], (last_rx_seq[p] + 1) % SEQ_SPACE));
    end
    rx_model_on = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  `HMK_TOP_TEST("top_upset_reset_sync", test_reset_upset())
  `HMK_TOP_TEST("top_upset_flush_close", test_flush_close())
  `HMK_TOP_TEST("top_hold_timer", test_hold_timer())
  `HMK_TOP_TEST("top_epoch_balance", test_epoch_balance())
  `HMK_TOP_TEST("top_heartbeat_gap", test_heartbeat_gap())
  `HMK_TOP_TEST("top_replay_expected", test_replay_expected())
