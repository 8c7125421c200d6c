// =============================================================================
// hmk_top_group_tests.svh
// VC0 order and losses across a link group
// =============================================================================

  localparam int unsigned DEST_PORT = 2;
  localparam int unsigned DEST_ROW = 102;

  // Rows 100 and 101 name the two links of the group, row 102 sends to port 2
  task automatic group_setup(input int unsigned first, input int unsigned second);
    route_entry_t entry;
    program_tables();
    apb.write(link_group(second), first);
    model.link_group[second] = first;
    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(first);
    entry.escape_port = PORT_W'(first);
    entry.minimal[first] = 1'b1;
    entry.minimal[second] = 1'b1;
    write_row(GROUP_ROW, 0, entry);
    entry.vc0_port = PORT_W'(second);
    entry.escape_port = PORT_W'(second);
    write_row(OTHER_ROW, 0, entry);
    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(DEST_PORT);
    entry.escape_port = PORT_W'(DEST_PORT);
    entry.minimal[DEST_PORT] = 1'b1;
    write_row(DEST_ROW, 0, entry);
  endtask

  task automatic group_streams(input int unsigned gap);
    for (int p = 1; p <= 4; p++) begin
      fork
        automatic int unsigned source = p;
        row_stream(source, VC_CONTROL, GROUP_ROW, gap, 8);
        row_stream(source, VC_CONTROL, OTHER_ROW, 300, 8);
        row_stream(source, VC_ESCAPE, GROUP_ROW, 120, 0);
      join_none
    end
  endtask

  // Packets for the row that left on a port in a window of head cycles
  function automatic int unsigned left_on(input int unsigned port, input longint unsigned start,
                                          input longint unsigned stop);
    int unsigned count;
    count = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.vc != VC_CONTROL || packet.data[0][32+H_PATH] || packet.data[0][59:48] != GROUP_ROW)
        continue;
      if (packet.delivered != 1 || packet.tx_head_cycle == NO_CYCLE) continue;
      if (packet.tx_head_cycle >= start && packet.tx_head_cycle < stop && packet.out_port == port)
        count++;
    end
    return count;
  endfunction

  // Losses toward the dead port outside its replay windows and open packets
  // must all be counted, in DROP_NO_PORT or IN_TRUNCATION
  task automatic group_loss_ledger(input string label, input int unsigned port);
    int unsigned truncations;
    int unsigned no_port;
    int unsigned toward_lost;
    int unsigned window_lost;
    int unsigned other_lost;
    logic [31:0] dead_port_drops;

    read_sum(IN_TRUNCATION, -1, truncations);
    read_sum(DROP_NO_PORT, -1, no_port);
    apb.read(port_reg(port, DROP_NO_PORT), dead_port_drops);
    toward_lost = 0;
    window_lost = 0;
    other_lost = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      bit            toward;
      packet = scoreboard.sent[i];
      if (packet.fate != FATE_DELIVER || (packet.delivered == 1 && !packet.truncated)) continue;
      if (holds(replay_set[SIDE_ROUTER][port], packet.id) ||
          holds(replay_set[SIDE_ENDPOINT][port], packet.id) ||
          holds(open_set[SIDE_ROUTER][port], packet.id) ||
          holds(open_set[SIDE_ENDPOINT][port], packet.id)) begin
        window_lost++;
        continue;
      end
      toward = 0;
      foreach (packet.legal_port[k]) if (packet.legal_port[k] == port) toward = 1;
      if (toward) toward_lost++;
      else begin
        other_lost++;
        if (other_lost <= 5) fail($sformatf("%s: %s lost with no counting cause", label,
                                            packet.describe()));
      end
    end
    $display("FIGURE small_%s_lost_toward_dead_port %0d", label, toward_lost);
    $display("FIGURE small_%s_drop_no_port_dead_port %0d", label, dead_port_drops);
    $display(
        "SUMMARY %s: %0d lost in the replay windows or open at the death, %0d lost toward port %0d, %0d counted in DROP_NO_PORT and IN_TRUNCATION",
        label, window_lost, toward_lost, port, truncations + no_port);
    if (toward_lost > truncations + no_port)
      fail($sformatf("%s: %0d packets toward port %0d lost, %0d counted", label, toward_lost, port,
                     truncations + no_port));
  endtask

  // VC0 tails of the row that entered after the mask and before the recovery
  task automatic group_waits(input string label, input longint unsigned masked,
                             output int unsigned worst, output int unsigned moved);
    worst = 0;
    moved = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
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
      moved++;
      if (int'(packet.tx_tail_cycle - packet.rx_pin_cycle) > worst)
        worst = int'(packet.tx_tail_cycle - packet.rx_pin_cycle);
    end
    $display("FIGURE small_%s_vc0_moved_packets %0d", label, moved);
    $display("FIGURE small_%s_vc0_tail_after_mask_max_cycles %0d", label, worst);
  endtask

  // ---------------------------------------------------------------------------
  // Death and recovery of a group link under VC0
  // ---------------------------------------------------------------------------

  // VC0 waits in the router behind the dying link and in the endpoint, whose
  // credits come back slowly. The link dies with VC0 in its replay buffer and
  // comes back, and VC0 runs on the row throughout.
  task automatic test_group_move();
    longint unsigned cut;
    longint unsigned masked;
    int unsigned     worst;
    int unsigned     moved;
    int unsigned     back;

    group_setup(GROUP_FIRST, GROUP_SECOND);
    model.flap_port = GROUP_FIRST;
    credit_hold_percent[GROUP_FIRST][VC_CONTROL] = 85;
    background_except(0);
    group_streams(150);
    wait_cycles(2000);

    arm_tracker(GROUP_FIRST);
    risk_port = GROUP_FIRST;
    scoreboard.mark_at_risk(GROUP_FIRST);
    $display("FIGURE small_group_move_endpoint_vc0_held_flits %0d",
             endpoint_buffered[GROUP_FIRST][VC_CONTROL]);
    cut = cycle;
    serdes_cut[0][GROUP_FIRST] = 1;
    serdes_cut[1][GROUP_FIRST] = 1;
    wait_masked(GROUP_FIRST, cut, "small_group_move", masked);
    model.link_up[GROUP_FIRST] = 0;
    wait_cycles(MASK_CYCLES);
    masked_port = GROUP_FIRST;
    while (track_death_cycle[SIDE_ROUTER][GROUP_FIRST] == NO_CYCLE && cycle < cut + 2 * DEATH_CYCLES)
      @(posedge clk);
    note($sformatf("group_move: %0d packets in the router replay window at the death",
                   replay_set[SIDE_ROUTER][GROUP_FIRST].size()));
    wait_cycles(2600);

    restore_link(GROUP_FIRST, "group_move restore");
    wait_cycles(3000);
    stop_traffic();
    model.flap_port = -1;
    drain("group_move");
    check_delivery("group_move", lost_total);

    group_waits("group_move", masked, worst, moved);
    back = left_on(GROUP_FIRST, recovered_cycle, NO_CYCLE);
    $display("FIGURE small_group_move_vc0_back_on_first_link %0d", back);
    if (moved == 0) fail("group_move: no VC0 packet for the row moved to the second link");
    if (back == 0) fail("group_move: VC0 for the row never returned to the first link");
    if (worst >= TIMEOUT_CYCLES)
      fail($sformatf("group_move: a VC0 tail after the mask took %0d cycles", worst));
    check_vc0_order("group_move");
    group_loss_ledger("group_move", GROUP_FIRST);
  endtask

  // ---------------------------------------------------------------------------
  // PORT_ENABLE change of a group port under VC0
  // ---------------------------------------------------------------------------

  // The endpoints of the group stand for the neighbor's input buffers. A VC0
  // flit leaves one with the VC0 credit that returns for it, in arrival order.
  int unsigned     peer_queue[2] [$];
  longint unsigned peer_leave    [int unsigned];

  for (genvar s = 0; s < 2; s++) begin : g_peer_watch
    always @(posedge clk) begin
      flit_t       flit;
      int unsigned id;
      if (gen_link[GROUP_FIRST+s].endpoint.return_credit.valid &&
          gen_link[GROUP_FIRST+s].endpoint.return_credit.vc == VC_W'(VC_CONTROL) &&
          peer_queue[s].size() != 0) begin
        id = peer_queue[s].pop_front();
        if (id != 0) peer_leave[id] = cycle;
      end
      if (gen_link[GROUP_FIRST+s].endpoint.rx_flit.valid &&
          gen_link[GROUP_FIRST+s].endpoint.rx_flit.vc == VC_W'(VC_CONTROL)) begin
        flit = gen_link[GROUP_FIRST+s].endpoint.rx_flit.flit;
        id = ((flit.kind == KIND_HEAD || flit.kind == KIND_SINGLE) && flit.data[31]) ?
            32'(flit.data[31:0]) : 0;
        peer_queue[s].push_back(id);
      end
    end
  end

  // A newer packet of a flow sent on the other link of the group must not
  // reach the pins before the older one has left the neighbor's buffer
  function automatic int unsigned peer_order_violations(input string label);
    int unsigned violations;
    violations = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet older;
      older = scoreboard.sent[i];
      if (older.vc != VC_CONTROL || older.data[0][32+H_PATH] || older.delivered != 1 ||
          older.data[0][59:48] != GROUP_ROW || !peer_leave.exists(older.id))
        continue;
      foreach (scoreboard.sent[j]) begin
        hmk_top_packet newer;
        newer = scoreboard.sent[j];
        if (newer.vc != VC_CONTROL || newer.data[0][32+H_PATH] || newer.delivered != 1 ||
            newer.source != older.source || newer.data[0][59:48] != GROUP_ROW ||
            newer.vc0_sequence <= older.vc0_sequence || newer.out_port == older.out_port)
          continue;
        if (newer.tx_head_cycle < peer_leave[older.id]) begin
          violations++;
          if (violations <= 5)
            fail($sformatf(
                 "%s: %s left port %0d in cycle %0d, before %s left the neighbor in cycle %0d",
                 label, newer.describe(), newer.out_port, newer.tx_head_cycle,
                 older.describe(), peer_leave[older.id]));
        end
      end
    end
    return violations;
  endfunction

  task automatic set_port_enable(input int unsigned port, input bit value);
    logic [31:0] enables;
    apb.read(PORT_ENABLE, enables);
    enables[port] = value;
    apb.write(PORT_ENABLE, enables);
  endtask

  // The endpoint of the first link withholds most VC0 credits, so VC0 packets
  // wait on that link when it is disabled. The group opens once the endpoint
  // has returned every VC0 credit, and only then does VC0 move. Nothing is
  // lost or counted, and VC0 keeps its order in both moves.
  task automatic test_group_enable();
    longint unsigned off;
    longint unsigned opened;
    longint unsigned on;
    int unsigned     away;
    int unsigned     back;
    logic     [15:0] none[$];

    group_setup(GROUP_FIRST, GROUP_SECOND);
    model.flap_port = GROUP_FIRST;
    credit_hold_percent[GROUP_FIRST][VC_CONTROL] = 85;
    background_except(0);
    group_streams(150);
    wait_cycles(2000);

    off = cycle;
    $display("FIGURE small_group_enable_endpoint_vc0_held_flits %0d",
             endpoint_buffered[GROUP_FIRST][VC_CONTROL]);
    set_port_enable(GROUP_FIRST, 0);
    wait_cycles(4);
    opened = NO_CYCLE;
    while (opened == NO_CYCLE && cycle < off + 40000) begin
      @(posedge clk);
      if (!dut.cfg_bus.vc0_closing[GROUP_FIRST]) opened = cycle;
    end
    if (opened == NO_CYCLE) begin
      fail("group_enable: the group did not open after PORT_ENABLE was cleared");
      return;
    end
    $display("FIGURE small_group_enable_disable_to_open_cycles %0d", opened - off);
    wait_cycles(1500);
    on = cycle;
    set_port_enable(GROUP_FIRST, 1);
    wait_cycles(2000);
    stop_traffic();
    model.flap_port = -1;
    drain("group_enable");
    check_delivery("group_enable", lost_total);
    if (lost_total != 0) fail($sformatf("group_enable: %0d packets lost", lost_total));

    away = left_on(GROUP_SECOND, opened, on);
    back = left_on(GROUP_FIRST, on + 100, NO_CYCLE);
    $display("FIGURE small_group_enable_vc0_on_second_link %0d", away);
    $display("FIGURE small_group_enable_vc0_back_on_first_link %0d", back);
    if (away == 0) fail("group_enable: VC0 for the row did not move to the second link");
    if (back == 0) fail("group_enable: VC0 for the row did not return to the first link");
    if (left_on(GROUP_FIRST, off + 100, on) != 0)
      fail("group_enable: VC0 for the row left on the disabled port");
    check_vc0_order("group_enable");
    $display("FIGURE small_group_enable_overtaken_at_neighbor %0d",
             peer_order_violations("group_enable"));
    expect_quiet("group_enable", none);
  endtask

  // ---------------------------------------------------------------------------
  // One-way death away from the router
  // ---------------------------------------------------------------------------

  // Only the direction toward the endpoint is cut. The endpoint decides the
  // death, and the router retrains on its INIT and never comes up. The router
  // takes the settle time as a death of its own, which LINK_DEATH does not
  // count, and VC0 of the row moves to the second link.
  localparam int unsigned SETTLE_CYCLES = 8 * 64 + 256;

  task automatic test_group_far_death();
    longint unsigned cut;
    longint unsigned left_up;
    longint unsigned masked;
    logic     [31:0] status;
    logic     [31:0] deaths;
    int unsigned     worst;
    int unsigned     moved;
    int unsigned     back;

    group_setup(GROUP_FIRST, GROUP_SECOND);
    model.flap_port = GROUP_FIRST;
    background_except(0);
    group_streams(150);
    wait_cycles(2000);

    arm_tracker(GROUP_FIRST);
    risk_port = GROUP_FIRST;
    scoreboard.mark_at_risk(GROUP_FIRST);
    cut = cycle;
    serdes_cut[1][GROUP_FIRST] = 1;
    left_up = NO_CYCLE;
    while (left_up == NO_CYCLE && cycle < cut + 2 * DEATH_CYCLES) begin
      @(posedge clk);
      if (!dut.u_fault.link_up[GROUP_FIRST]) left_up = cycle;
    end
    if (left_up == NO_CYCLE) begin
      fail("group_far_death: router port never left up");
      return;
    end
    $display("FIGURE small_group_far_death_cut_to_leave_cycles %0d", left_up - cut);

    masked = NO_CYCLE;
    do begin
      apb.read(port_reg(GROUP_FIRST, PORT_STATUS), status);
      if (status[PORT_STATUS_MASKED]) masked = apb.last_setup_cycle;
    end while (masked == NO_CYCLE && cycle < left_up + SETTLE_CYCLES + 200);
    if (masked == NO_CYCLE) begin
      fail($sformatf("group_far_death: port %0d not masked %0d cycles after it left up",
                     GROUP_FIRST, SETTLE_CYCLES + 200));
      return;
    end
    $display("FIGURE small_group_far_death_leave_to_mask_cycles %0d", masked - left_up);
    if (masked + 4 < left_up + SETTLE_CYCLES ||
        masked > left_up + SETTLE_CYCLES + MASK_CYCLES + APB_POLL_CYCLES)
      fail($sformatf("group_far_death: masked %0d cycles after the link left up, expected %0d",
                     masked - left_up, SETTLE_CYCLES));
    if (!status[PORT_STATUS_DEAD] || status[PORT_STATUS_LIVE])
      fail($sformatf("group_far_death: status %08h after the mask", status));
    apb.read(port_reg(GROUP_FIRST, LINK_DEATH), deaths);
    if (deaths != 0) fail($sformatf("group_far_death: LINK_DEATH %0d, expected 0", deaths));
    model.link_up[GROUP_FIRST] = 0;
    masked_port = GROUP_FIRST;
    wait_cycles(2600);

    restore_link(GROUP_FIRST, "group_far_death restore");
    wait_cycles(3000);
    stop_traffic();
    model.flap_port = -1;
    drain("group_far_death");
    check_delivery("group_far_death", lost_total);

    group_waits("group_far_death", masked, worst, moved);
    back = left_on(GROUP_FIRST, recovered_cycle, NO_CYCLE);
    $display("FIGURE small_group_far_death_vc0_back_on_first_link %0d", back);
    if (moved == 0) fail("group_far_death: no VC0 packet for the row moved to the second link");
    if (back == 0) fail("group_far_death: VC0 for the row never returned to the first link");
    check_vc0_order("group_far_death");
    group_loss_ledger("group_far_death", GROUP_FIRST);
  endtask

  // ---------------------------------------------------------------------------
  // One-way death toward the router
  // ---------------------------------------------------------------------------

  // VC0 from the endpoint of the first link waits in the router for port 2.
  // Only the direction toward the router is cut, so the router decides the
  // death. VC0 that then arrives on the second link for the same port must
  // not leave before the packets the router had received on the first.
  task automatic test_group_oneway();
    longint unsigned cut;
    longint unsigned left_up;
    longint unsigned last_old;
    longint unsigned first_new;
    int unsigned     old_count;
    int unsigned     new_count;
    int unsigned     early;

    group_setup(GROUP_FIRST, GROUP_SECOND);
    credit_freeze[DEST_PORT][VC_CONTROL] = 1;
    traffic_on = 1;
    fork
      row_stream(GROUP_FIRST, VC_CONTROL, DEST_ROW, 16, 8);
    join_none
    wait_cycles(1800);

    risk_port = GROUP_FIRST;
    scoreboard.mark_at_risk(GROUP_FIRST);
    cut = cycle;
    serdes_cut[0][GROUP_FIRST] = 1;
    left_up = NO_CYCLE;
    while (left_up == NO_CYCLE && cycle < cut + 2 * DEATH_CYCLES) begin
      @(posedge clk);
      if (!dut.u_fault.link_up[GROUP_FIRST]) left_up = cycle;
    end
    if (left_up == NO_CYCLE) begin
      fail("group_oneway: router port never left up");
      return;
    end
    $display("FIGURE small_group_oneway_cut_to_leave_cycles %0d", left_up - cut);

    fork
      row_stream(GROUP_SECOND, VC_CONTROL, DEST_ROW, 16, 8);
    join_none
    wait_cycles(400);
    credit_freeze[DEST_PORT][VC_CONTROL] = 0;
    wait_cycles(1500);
    traffic_on = 0;
    wait_cycles(50);
    restore_link(GROUP_FIRST, "group_oneway restore");
    drain("group_oneway");
    check_delivery("group_oneway", lost_total);

    // Heads received on the first link before it left up, against heads that
    // reached the second link's pins two cycles or more after that
    last_old = 0;
    first_new = NO_CYCLE;
    old_count = 0;
    new_count = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.vc != VC_CONTROL || packet.data[0][59:48] != DEST_ROW) continue;
      if (packet.delivered != 1 || packet.truncated || packet.tx_head_cycle == NO_CYCLE) continue;
      if (packet.source == GROUP_FIRST && packet.rx_pin_cycle < left_up) begin
        old_count++;
        if (packet.tx_head_cycle > last_old) last_old = packet.tx_head_cycle;
      end
      if (packet.source == GROUP_SECOND && packet.rx_pin_cycle >= left_up + 2) begin
        new_count++;
        if (packet.tx_head_cycle < first_new) first_new = packet.tx_head_cycle;
      end
    end
    early = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.vc != VC_CONTROL || packet.data[0][59:48] != DEST_ROW) continue;
      if (packet.source == GROUP_SECOND && packet.rx_pin_cycle >= left_up + 2 &&
          packet.delivered == 1 && packet.tx_head_cycle < last_old)
        early++;
    end
    $display("FIGURE small_group_oneway_old_vc0_packets %0d", old_count);
    $display("FIGURE small_group_oneway_new_vc0_packets %0d", new_count);
    $display("FIGURE small_group_oneway_new_before_old %0d", early);
    if (old_count == 0 || new_count == 0)
      fail($sformatf("group_oneway: set-up gave %0d old and %0d new packets", old_count,
                     new_count));
    if (early != 0)
      fail($sformatf(
           "group_oneway: %0d packets from the second link left before the last packet received on the first (cycle %0d)",
           early, last_old));
  endtask

  `HMK_TOP_TEST("top_group_move", test_group_move())
  `HMK_TOP_TEST("top_group_enable", test_group_enable())
  `HMK_TOP_TEST("top_group_oneway", test_group_oneway())
  `HMK_TOP_TEST("top_group_far_death", test_group_far_death())
