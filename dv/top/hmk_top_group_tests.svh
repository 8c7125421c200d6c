// =============================================================================
// hmk_top_group_tests.svh
// VC0 order and losses across a link group
// =============================================================================

  localparam int unsigned DEST_PORT = 2;
  localparam int unsigned DEST_ROW = 102;
  localparam int unsigned SETTLE_CYCLES = 8 * int'(DEFAULT_HEARTBEAT_PERIOD) + 256;
  localparam int unsigned OPEN_CYCLES = 2 + 4;
  localparam int unsigned TIMER_CYCLES = TIMEOUT_CYCLES + TIMEOUT_RESOLUTION;
  localparam int unsigned CREDIT_LOOP_CYCLES = 2 * 6 + 8;

  // Group state of ports 5 and 6 on every change, with +group_trace
  bit group_trace = 0;
  initial group_trace = $test$plusargs("group_trace");

  always @(posedge clk) begin
    static logic [127:0] last = '0;
    logic [127:0] now;
    if (group_trace) begin
      now = {dut.u_fault.vc0_q.closing[GROUP_FIRST], dut.u_fault.settled[GROUP_SECOND:GROUP_FIRST],
             dut.u_fault.vc0_q.claimed, dut.u_fault.vc0_q.owned, dut.u_fault.live_q,
             dut.u_fault.link_up, dut.u_fault.gone[GROUP_SECOND:GROUP_FIRST],
             dut.u_fault.vc0_q.outstanding[GROUP_FIRST], dut.u_fault.vc0_q.outstanding[GROUP_SECOND],
             dut.u_fault.vc0_q.inflow[GROUP_FIRST], dut.u_fault.vc0_q.inflow[GROUP_SECOND],
             dut.u_fault.port_masked, dut.u_fault.port_dead};
      if (now != last)
        $display("GROUP %0d closing %0b settled %b claimed %b owned %b live %b up %b gone %b out %0d %0d inflow %0d %0d masked %b dead %b",
                 cycle, dut.u_fault.vc0_q.closing[GROUP_FIRST],
                 dut.u_fault.settled[GROUP_SECOND:GROUP_FIRST], dut.u_fault.vc0_q.claimed,
                 dut.u_fault.vc0_q.owned, dut.u_fault.live_q, dut.u_fault.link_up,
                 dut.u_fault.gone[GROUP_SECOND:GROUP_FIRST],
                 dut.u_fault.vc0_q.outstanding[GROUP_FIRST],
                 dut.u_fault.vc0_q.outstanding[GROUP_SECOND], dut.u_fault.vc0_q.inflow[GROUP_FIRST],
                 dut.u_fault.vc0_q.inflow[GROUP_SECOND], dut.u_fault.port_masked,
                 dut.u_fault.port_dead);
      last = now;
    end
  end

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

  function automatic bit toward_group(input hmk_top_packet packet);
    if (packet.vc != VC_CONTROL) return 0;
    foreach (packet.legal_port[k])
      if (packet.legal_port[k] == GROUP_FIRST || packet.legal_port[k] == GROUP_SECOND) return 1;
    return 0;
  endfunction

  function automatic bit group_row_vc0(input hmk_top_packet packet);
    return packet.vc == VC_CONTROL && !packet.data[0][32+H_PATH] &&
        (packet.data[0][59:48] == GROUP_ROW || packet.data[0][59:48] == OTHER_ROW);
  endfunction

  // The group cannot open before the dead port has been down for the settle
  // time, so no VC0 head routed after the death may leave on the group sooner
  function automatic int unsigned group_early_heads(input string label,
                                                    input longint unsigned death_low,
                                                    input longint unsigned death_high);
    int unsigned early;
    early = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (!group_row_vc0(packet) || packet.delivered != 1 || packet.rx_pin_cycle == NO_CYCLE ||
          packet.rx_pin_cycle < death_high || packet.tx_head_cycle == NO_CYCLE)
        continue;
      if (packet.tx_head_cycle < death_low + SETTLE_CYCLES) begin
        early++;
        if (early <= 5)
          fail($sformatf("%s: %s reached the pins in cycle %0d and left in cycle %0d, before %0d",
                         label, packet.describe(), packet.rx_pin_cycle, packet.tx_head_cycle,
                         death_low + SETTLE_CYCLES));
      end
    end
    return early;
  endfunction

  // Latest open of the group after a death seen by the mask poll in cycle
  // masked. The death lies at most one APB poll before the poll that saw
  // it, and the group opens by the later of S and the packet timer after it.
  function automatic longint unsigned group_open_by(input longint unsigned masked);
    return masked + APB_POLL_CYCLES + (SETTLE_CYCLES > TIMER_CYCLES ? SETTLE_CYCLES : TIMER_CYCLES) +
        OPEN_CYCLES;
  endfunction

  // Tail bound of a VC0 packet of the row that reaches the pins after the
  // mask. The death closes the group. The dead port is settled S cycles after
  // its link left up, or once the packet timer has cut every VC0 packet
  // committed to it, whichever is later, and the group opens within 6 cycles
  // of that. From then on the packet waits for the VC0 flits ahead of it: the
  // packets toward the group that reached the pins before it, the packets
  // ahead of it on its own input VC, and, because output VC0 passes between
  // inputs in round-robin order, one packet of every other input for each
  // round its own input needs. Packets that left before the packet could
  // start, or never arrived intact, are not charged, and packets ahead on its
  // own input VC toward outputs outside the group only their length, because
  // VC0 toward those outputs is light here. Port 6 spends at most one word in
  // 32 on ACKs and one in 64 on heartbeats, so the flits take 64/61 cycles
  // each, and the idle latency and one credit loop are added.
  function automatic longint unsigned group_tail_bound(input hmk_top_packet packet,
                                                       input longint unsigned open_by);
    longint unsigned start;
    int unsigned     flits;
    int unsigned     own_ahead;
    int unsigned     later[NUM_PORTS];
    start = packet.rx_pin_cycle > open_by ? packet.rx_pin_cycle : open_by;
    flits = packet.length();
    own_ahead = 0;
    foreach (scoreboard.sent[j]) begin
      hmk_top_packet other;
      other = scoreboard.sent[j];
      if (other == packet || other.vc != VC_CONTROL || other.delivered != 1 || other.truncated ||
          other.rx_pin_cycle == NO_CYCLE || other.rx_pin_cycle >= packet.rx_pin_cycle)
        continue;
      if (other.tx_tail_cycle != NO_CYCLE && other.tx_tail_cycle < start) continue;
      if (!toward_group(other) && other.source != packet.source) continue;
      flits += other.length();
      if (other.source == packet.source) own_ahead++;
    end
    for (int p = 0; p < NUM_PORTS; p++) later[p] = 0;
    foreach (scoreboard.sent[j]) begin
      hmk_top_packet other;
      other = scoreboard.sent[j];
      if (other == packet || other.source == packet.source || !toward_group(other) ||
          other.rx_pin_cycle == NO_CYCLE || other.rx_pin_cycle < packet.rx_pin_cycle)
        continue;
      if (later[other.source] > own_ahead) continue;
      later[other.source]++;
      flits += other.length();
    end
    return start + (longint'(flits) * 64 + 60) / 61 + IDLE_LATENCY_LIMIT + CREDIT_LOOP_CYCLES;
  endfunction

  // The bound holds on the second link only. Once the first link is live
  // again the group closes, and a head routed after that returns to the
  // first link, whose rate the endpoint sets by the credits it withholds.
  // Such a packet is held to no bound if its own bound reaches the poll
  // that saw the first link live, because the live change lies within that
  // poll.
  task automatic group_tail_check(input string label, input longint unsigned masked,
                                  input longint unsigned open_by, output int unsigned over);
    longint unsigned bound;
    int unsigned     slack;
    int unsigned     checked;
    int unsigned     returned;
    over = 0;
    slack = NO_CYCLE;
    checked = 0;
    returned = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.vc != VC_CONTROL || packet.data[0][32+H_PATH] || packet.data[0][59:48] != GROUP_ROW)
        continue;
      if (packet.rx_pin_cycle == NO_CYCLE || packet.rx_pin_cycle < masked + MASK_CYCLES ||
          packet.rx_pin_cycle >= recovered_cycle || packet.delivered != 1 || packet.truncated)
        continue;
      bound = group_tail_bound(packet, open_by);
      if (packet.out_port == GROUP_FIRST && bound + APB_POLL_CYCLES >= recovered_cycle) begin
        returned++;
        continue;
      end
      checked++;
      if (packet.tx_tail_cycle > bound) begin
        over++;
        if (over <= 5)
          fail($sformatf("%s: %s entered in cycle %0d, left port %0d from cycle %0d to %0d, bound %0d",
                         label, packet.describe(), packet.rx_pin_cycle, packet.out_port,
                         packet.tx_head_cycle, packet.tx_tail_cycle, bound));
      end else if (bound - packet.tx_tail_cycle < slack) begin
        slack = int'(bound - packet.tx_tail_cycle);
      end
    end
    $display("FIGURE small_%s_vc0_tail_checked_packets %0d", label, checked);
    $display("FIGURE small_%s_vc0_tail_returned_packets %0d", label, returned);
    $display("FIGURE small_%s_vc0_tail_over_bound %0d", label, over);
    if (slack != NO_CYCLE) $display("FIGURE small_%s_vc0_tail_least_slack_cycles %0d", label, slack);
    if (checked == 0) fail($sformatf("%s: no VC0 packet of the row left on the second link", label));
  endtask

  // ---------------------------------------------------------------------------
  // Death and recovery of a group link under VC0
  // ---------------------------------------------------------------------------

  // VC0 waits in the router behind the dying link and in the endpoint, whose
  // credits come back slowly. The link dies with VC0 in its replay buffer and
  // comes back, and VC0 runs on the row throughout. The death lies within 16
  // cycles before the mask and one APB poll either way of the poll that saw
  // it, and the group opens by the later of S and the packet timer after it.
  task automatic test_group_move();
    longint unsigned cut;
    longint unsigned masked;
    longint unsigned death_low;
    longint unsigned death_high;
    int unsigned     worst;
    int unsigned     moved;
    int unsigned     back;
    int unsigned     over;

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

    death_low = masked - MASK_CYCLES - APB_POLL_CYCLES;
    death_high = masked + APB_POLL_CYCLES;
    $display("FIGURE small_group_move_vc0_heads_before_settle %0d",
             group_early_heads("group_move", death_low, death_high));
    group_tail_check("group_move", masked, group_open_by(masked), over);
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

  // VC0 packets that left the first link while it was disabled. Only a packet
  // committed to the port before the write may still leave there, on the
  // credits that the endpoint returns. Its head must therefore have reached
  // the router before the write, and it must leave before the group opens,
  // because the port is settled only when no VC0 packet is committed to it.
  function automatic int unsigned disabled_departures(
      input string label, input longint unsigned written, input longint unsigned opened,
      input longint unsigned on, output longint unsigned latest);
    int unsigned count;
    count  = 0;
    latest = written;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.vc != VC_CONTROL || packet.data[0][32+H_PATH] || packet.delivered != 1 ||
          packet.out_port != GROUP_FIRST || packet.tx_head_cycle == NO_CYCLE ||
          packet.tx_head_cycle < written || packet.tx_head_cycle >= on)
        continue;
      count++;
      if (packet.tx_head_cycle > latest) latest = packet.tx_head_cycle;
      if (packet.rx_pin_cycle >= written)
        fail($sformatf("%s: %s reached the router in cycle %0d, after the write in cycle %0d, and left the disabled port %0d in cycle %0d",
                       label, packet.describe(), packet.rx_pin_cycle, written, GROUP_FIRST,
                       packet.tx_head_cycle));
      else if (packet.tx_head_cycle >= opened)
        fail($sformatf("%s: %s left the disabled port %0d in cycle %0d, after the group opened in cycle %0d",
                       label, packet.describe(), GROUP_FIRST, packet.tx_head_cycle, opened));
    end
    return count;
  endfunction

  // The endpoint of the first link withholds most VC0 credits, so VC0 packets
  // wait on that link when it is disabled. The group opens once the endpoint
  // has returned every VC0 credit, and only then does VC0 move. The endpoint
  // counts the flits whose credits it holds, so the bench sees the first
  // cycle in which it holds none, and the open must not come before it.
  // Nothing is lost or counted, and VC0 keeps its order in both moves.
  task automatic test_group_enable();
    longint unsigned off;
    longint unsigned written;
    longint unsigned released;
    longint unsigned opened;
    longint unsigned on;
    longint unsigned latest;
    int unsigned     away;
    int unsigned     back;
    int unsigned     late;
    logic     [15:0] none[$];

    // Light VC0 toward the group
    //
    // Port 5 takes about 0.09 VC0 flit per cycle against the 0.15 that its
    // endpoint releases, and port 6 about 0.21 while port 5 is disabled, both
    // below the link rate of 0.968. Heavier VC0 fills port 6 after the open
    // for longer than PACKET_TIMEOUT, and strict VC0 priority lets the timers
    // cut the bulk heads waiting there.
    group_setup(GROUP_FIRST, GROUP_SECOND);
    model.flap_port = GROUP_FIRST;
    credit_hold_percent[GROUP_FIRST][VC_CONTROL] = 85;
    background_except(0, 400);
    group_streams(400);
    wait_cycles(2000);

    off = cycle;
    $display("FIGURE small_group_enable_endpoint_vc0_held_flits %0d",
             endpoint_buffered[GROUP_FIRST][VC_CONTROL]);
    set_port_enable(GROUP_FIRST, 0);
    written = cycle;

    // Wait for the open, and note when the endpoint first holds no VC0 flit
    released = NO_CYCLE;
    opened = NO_CYCLE;
    while (opened == NO_CYCLE && cycle < off + 40000) begin
      @(posedge clk);
      if (released == NO_CYCLE && endpoint_buffered[GROUP_FIRST][VC_CONTROL] == 0)
        released = cycle;
      if (cycle > written + 4 && !dut.cfg_bus.vc0_closing[GROUP_FIRST]) opened = cycle;
    end
    if (opened == NO_CYCLE) begin
      fail("group_enable: the group did not open after PORT_ENABLE was cleared");
      return;
    end
    $display("FIGURE small_group_enable_disable_to_open_cycles %0d", opened - off);
    if (released == NO_CYCLE) begin
      fail($sformatf("group_enable: the group opened in cycle %0d while the endpoint of port %0d still held VC0 flits",
                     opened, GROUP_FIRST));
      return;
    end
    $display("FIGURE small_group_enable_write_to_endpoint_release_cycles %0d", released - written);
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
    late = disabled_departures("group_enable", written, opened, on, latest);
    $display("FIGURE small_group_enable_vc0_left_disabled_port %0d", late);
    $display("FIGURE small_group_enable_write_to_last_departure_cycles %0d", latest - written);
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

  // ---------------------------------------------------------------------------
  // Heads held by a closed group
  // ---------------------------------------------------------------------------

  // Port 5 is cleared in PORT_ENABLE while its endpoint withholds every VC0
  // credit, so the group stays closed until the credits come back. A
  // table-addressed VC0 head from port 1 waits with the path-addressed VC0
  // packet to port 2 behind it, and a path-addressed VC0 packet from port 7
  // to port 6 waits as well. A path-addressed VC0 packet from port 4 to port
  // 2 and VC1 for the row go on. The close lasts longer than the packet
  // timer, and nothing is cut. Once the endpoint releases them, the 32 VC0
  // credits come back one per word, and the group opens and the two held
  // packets on port 1 leave within the limit below.
  task automatic test_group_path_hold();
    localparam int unsigned CLOSE_CYCLES = TIMER_CYCLES + 400;
    localparam int unsigned OPEN_LIMIT = (4 * 8 * 64 + 60) / 61 + CREDIT_LOOP_CYCLES + OPEN_CYCLES +
        IDLE_LATENCY_LIMIT + 8 + 4;
    hmk_top_packet   early[$];
    hmk_top_packet   table_head;
    hmk_top_packet   behind;
    hmk_top_packet   to_group;
    hmk_top_packet   passing[$];
    longint unsigned released;
    int unsigned     truncations;
    logic     [15:0] none[$];

    group_setup(GROUP_FIRST, GROUP_SECOND);
    credit_freeze[GROUP_FIRST][VC_CONTROL] = 1;
    for (int n = 0; n < 4; n++) begin
      early.push_back(make_packet(3, VC_CONTROL, logical_header(0, 0, 12'(GROUP_ROW), 16'(n)), 8));
      send(early[n]);
    end
    wait_cycles(300);
    foreach (early[n])
      if (early[n].tx_head_cycle == NO_CYCLE || early[n].out_port != GROUP_FIRST)
        fail($sformatf("group_path_hold: set-up %s did not leave on port %0d", early[n].describe(),
                       GROUP_FIRST));

    set_port_enable(GROUP_FIRST, 0);
    model.port_enable[GROUP_FIRST] = 0;
    wait_cycles(20);

    table_head = make_packet(1, VC_CONTROL, logical_header(0, 0, 12'(GROUP_ROW), 16'h0), 8);
    behind = make_packet(1, VC_CONTROL, hop_to(DEST_PORT), 4);
    to_group = make_packet(7, VC_CONTROL, hop_to(GROUP_SECOND), 8);
    passing.push_back(make_packet(4, VC_CONTROL, hop_to(DEST_PORT), 8));
    passing.push_back(make_packet(2, VC_ESCAPE, logical_header(0, 0, 12'(GROUP_ROW), 16'h0), 8));
    send(table_head);
    send(behind);
    send(to_group);
    foreach (passing[n]) send(passing[n]);
    wait_cycles(CLOSE_CYCLES);

    if (table_head.tx_head_cycle != NO_CYCLE)
      fail("group_path_hold: table-addressed VC0 left while the group was closed");
    if (behind.tx_head_cycle != NO_CYCLE)
      fail("group_path_hold: path-addressed VC0 behind a held head left while the group was closed");
    if (to_group.tx_head_cycle != NO_CYCLE)
      fail("group_path_hold: path-addressed VC0 to port 6 left while the group was closed");
    foreach (passing[n])
      if (passing[n].delivered != 1)
        fail($sformatf("group_path_hold: %s not delivered while the group was closed",
                       passing[n].describe()));
    read_sum(IN_TRUNCATION, -1, truncations);
    if (truncations != 0)
      fail($sformatf("group_path_hold: %0d packets cut while the group was closed", truncations));

    released = cycle;
    credit_freeze[GROUP_FIRST][VC_CONTROL] = 0;
    wait_cycles(OPEN_LIMIT);
    if (table_head.delivered != 1 || behind.delivered != 1 || to_group.delivered != 1)
      fail($sformatf("group_path_hold: held packets not delivered %0d cycles after the credits came back",
                     OPEN_LIMIT));
    else begin
      $display("FIGURE small_group_path_hold_release_to_head_cycles %0d",
               table_head.tx_head_cycle - released);
      if (table_head.out_port != GROUP_SECOND)
        fail($sformatf("group_path_hold: table-addressed VC0 left on port %0d", table_head.out_port));
      if (behind.tx_head_cycle < table_head.tx_head_cycle)
        fail("group_path_hold: the path-addressed packet overtook the held head");
    end

    set_port_enable(GROUP_FIRST, 1);
    model.port_enable[GROUP_FIRST] = 1;
    wait_cycles(200);
    drain("group_path_hold");
    check_delivery("group_path_hold", lost_total);
    if (lost_total != 0) fail($sformatf("group_path_hold: %0d packets lost", lost_total));
    check_vc0_order("group_path_hold");
    expect_quiet("group_path_hold", none);
  endtask

  // ---------------------------------------------------------------------------
  // Port restart of a group link
  // ---------------------------------------------------------------------------

  // The router restarts port 5 under the VC0 streams of the group while the
  // endpoint of port 5 sends nothing. The link is up again well within S, so
  // the group opens on port 5 once it is up and credited, and VC0 for row
  // 100 never leaves on port 6. Port 5 is neither masked nor dead, and every
  // packet lost is one the restart may remove and is counted.
  task automatic test_group_restart();
    longint unsigned restart;
    longint unsigned live_again;
    logic     [31:0] status;
    int unsigned     moved;
    int unsigned     back;
    int unsigned     losses;
    int unsigned     counted;

    group_setup(GROUP_FIRST, GROUP_SECOND);
    model.flap_port = GROUP_FIRST;
    traffic_on = 1;
    group_streams(150);
    wait_cycles(2000);

    risk_port = GROUP_FIRST;
    scoreboard.mark_at_risk(GROUP_FIRST);
    restart = cycle;
    apb.write(port_reg(GROUP_FIRST, PORT_CTRL), PORT_CTRL_RESTART);
    wait_cycles(RESTART_CYCLES + 4);
    wait_port_live(GROUP_FIRST, "group_restart");
    live_again = cycle;
    $display("FIGURE small_group_restart_restart_to_live_cycles %0d", live_again - restart);
    if (live_again - restart >= SETTLE_CYCLES)
      fail($sformatf("group_restart: port %0d live again only after %0d cycles", GROUP_FIRST,
                     live_again - restart));
    recovered_cycle = cycle;
    risk_port = -2;
    wait_cycles(2000);
    stop_traffic();
    model.flap_port = -1;
    drain("group_restart");
    check_delivery("group_restart", lost_total);

    apb.read(port_reg(GROUP_FIRST, PORT_STATUS), status);
    if (status[PORT_STATUS_MASKED] || status[PORT_STATUS_DEAD] || !status[PORT_STATUS_LIVE])
      fail($sformatf("group_restart: port %0d status %08h at the end", GROUP_FIRST, status));
    apb.read_expect(port_reg(GROUP_FIRST, LINK_DEATH), 0, "group_restart LINK_DEATH");
    moved = left_on(GROUP_SECOND, restart, NO_CYCLE);
    back = left_on(GROUP_FIRST, live_again, NO_CYCLE);
    $display("FIGURE small_group_restart_vc0_on_second_link %0d", moved);
    $display("FIGURE small_group_restart_vc0_on_first_link_after %0d", back);
    if (moved != 0)
      fail($sformatf("group_restart: %0d VC0 packets for the row left on port %0d", moved,
                     GROUP_SECOND));
    if (back == 0) fail("group_restart: VC0 for the row did not go on on the restarted port");
    check_vc0_order("group_restart");
    read_loss_counters(losses);
    counted = losses + endpoint_replay_truncated[GROUP_FIRST] + endpoint_tx_cut[GROUP_FIRST] +
        endpoint_rx_close[GROUP_FIRST];
    $display("SUMMARY group_restart: %0d at-risk packets lost or cut, %0d counted", lost_total,
             counted);
    if (lost_total > counted)
      fail($sformatf("group_restart: %0d packets lost but only %0d counted", lost_total, counted));
  endtask

  `HMK_TOP_TEST("top_group_move", test_group_move())
  `HMK_TOP_TEST("top_group_enable", test_group_enable())
  `HMK_TOP_TEST("top_group_oneway", test_group_oneway())
  `HMK_TOP_TEST("top_group_far_death", test_group_far_death())
  `HMK_TOP_TEST("top_group_path_hold", test_group_path_hold())
  `HMK_TOP_TEST("top_group_restart", test_group_restart())
