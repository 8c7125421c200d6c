// =============================================================================
// hmk_fabric_group_tests.svh
// VC0 order across a link group of two routers
// =============================================================================

  // Routers 0 and 1 of the mixed fabric share the group of ports 4 and 5,
  // and port 4 is the VC0 port of every row between them
  localparam int unsigned GROUP_NEAR = 0;
  localparam int unsigned GROUP_FAR = 1;
  localparam int unsigned GROUP_FIRST = 4;
  localparam int unsigned GROUP_SECOND = 5;

  localparam int unsigned DEATH_CYCLES = 4 * int'(DEFAULT_HEARTBEAT_PERIOD);
  localparam int unsigned SETTLE_CYCLES = 8 * int'(DEFAULT_HEARTBEAT_PERIOD) + 256;
  localparam int unsigned MASK_CYCLES = 16;
  localparam int unsigned OPEN_CYCLES = 2 + 4;
  localparam int unsigned FORWARD_LIMIT = 62;
  localparam int unsigned MOVE_SLACK = 200;
  localparam int unsigned POLL_SLACK = 64;
  localparam int unsigned WALK_CYCLES = 150;

  // A drop of at most 3 x HEARTBEAT_PERIOD is recovered by retry alone
  localparam int unsigned SHORT_CUT_CYCLES = 3 * int'(DEFAULT_HEARTBEAT_PERIOD) - 40;

  // Endpoints hold back half their VC0 credits, so VC0 queues up behind the
  // group in both routers
  localparam int unsigned GROUP_CREDIT_HOLD = 50;
  localparam int unsigned GROUP_QUEUE_FLITS = 24;
  localparam int unsigned GROUP_GAP = 16;
  localparam int unsigned GROUP_MAX_LENGTH = 8;

  typedef enum int {
    GROUP_DEATH,
    GROUP_ONEWAY,
    GROUP_SHORT
  } group_cut_e;

  localparam int unsigned LOSS_COUNTERS = 7;
  localparam logic [15:0] LOSS_OFFSETS[LOSS_COUNTERS] = '{
      IN_TRUNCATION, DROP_NO_PORT, LINK_REPLAY_TRUNCATED, LINK_REPLAY_UNRESOLVED, IN_LINK_CLOSE,
      IN_FLUSH, IN_HEAD_DISCARD};
  localparam string LOSS_NAMES[LOSS_COUNTERS] = '{
      "IN_TRUNCATION", "DROP_NO_PORT", "LINK_REPLAY_TRUNCATED", "LINK_REPLAY_UNRESOLVED",
      "IN_LINK_CLOSE", "IN_FLUSH", "IN_HEAD_DISCARD"};

  bit              group_risk;
  int unsigned     group_sources[$];
  longint unsigned phase_start  [PHASES];

  // ---------------------------------------------------------------------------
  // Set-up and traffic
  // ---------------------------------------------------------------------------

  // Both directions of the first link are watched from the core reset on,
  // so that the expected numbers of the receivers are known
  function automatic void watch_group();
    watched[slot_of(GROUP_NEAR, GROUP_FIRST)] = 1;
    watched[slot_of(GROUP_FAR, GROUP_FIRST)] = 1;
  endfunction

  task automatic local_write(input int unsigned router, input logic [15:0] offset,
                             input logic [31:0] value);
    case (router)
      0: gen_router[0].apb.write(offset, value);
      1: gen_router[1].apb.write(offset, value);
      2: gen_router[2].apb.write(offset, value);
      default: gen_router[3].apb.write(offset, value);
    endcase
  endtask

  function automatic bit crosses_group(hmk_top_packet packet);
    int unsigned dest;
    if (packet.vc != VC_CONTROL || !fabric.track.exists(packet.id)) return 0;
    dest = fabric.track[packet.id].dest_slot;
    return router_of(packet.source) != router_of(dest) &&
        router_of(packet.source) <= GROUP_FAR && router_of(dest) <= GROUP_FAR;
  endfunction

  // Every VC0 packet across the group that is not yet delivered may be lost
  // at the death, and so may those queued until the group has moved
  function automatic void mark_group_risk();
    foreach (fabric.sent[i])
    if (fabric.sent[i].fate == FATE_DELIVER && fabric.sent[i].delivered == 0 &&
        crosses_group(fabric.sent[i]))
      fabric.sent[i].at_risk = 1;
  endfunction

  task automatic group_send(input int unsigned source, input int unsigned dest,
                            input int unsigned length);
    hmk_top_packet packet;
    packet = make_packet(source, VC_CONTROL,
                         logical_header(1'($urandom), 1'b0, 12'(dest), 16'($urandom)), length);
    packet.queued_cycle = cycle;
    fabric.add_data_packet(packet, dest);
    if (group_risk) packet.at_risk = 1;
    tx_queue[source][VC_CONTROL].push_back(packet);
  endtask

  task automatic group_generator(input int unsigned source);
    int unsigned other;
    other = router_of(source) == GROUP_NEAR ? GROUP_FAR : GROUP_NEAR;
    while (traffic_on) begin
      if (queued_flits(source) > GROUP_QUEUE_FLITS) begin
        @(posedge clk);
        continue;
      end
      group_send(source, slot_of(other, 1 + $urandom % ENDPOINT_PORTS),
                 1 + $urandom % GROUP_MAX_LENGTH);
      wait_cycles($urandom % GROUP_GAP);
    end
    generators_done++;
  endtask

  // Only the endpoints of the two routers send, so the others count as done
  task automatic start_group_traffic();
    group_sources.delete();
    foreach (endpoint_slots[i])
    if (router_of(endpoint_slots[i]) <= GROUP_FAR) group_sources.push_back(endpoint_slots[i]);
    traffic_on = 1;
    generators_done = endpoint_slots.size() - group_sources.size();
    foreach (group_sources[i]) begin
      credit_hold_percent[group_sources[i]][VC_CONTROL] = GROUP_CREDIT_HOLD;
      fork
        automatic int unsigned source = group_sources[i];
        group_generator(source);
      join_none
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port state
  // ---------------------------------------------------------------------------

  task automatic wait_status(input int unsigned router, input int unsigned bit_index,
                             input longint unsigned limit, output longint unsigned seen);
    logic [31:0] status;
    seen = NO_CYCLE;
    do begin
      local_read(router, port_reg(GROUP_FIRST, PORT_STATUS), status);
      if (status[bit_index]) seen = cycle;
    end while (seen == NO_CYCLE && cycle < limit);
  endtask

  // Loss counters of both routers, read and cleared
  task automatic read_losses(output int unsigned total, input bit show);
    logic [31:0] value;
    total = 0;
    for (int r = GROUP_NEAR; r <= GROUP_FAR; r++)
      for (int p = 1; p < NUM_PORTS; p++)
        for (int k = 0; k < LOSS_COUNTERS; k++) begin
          local_read(r, port_reg(p, LOSS_OFFSETS[k]), value);
          total += value;
          if (show && value != 0)
            $display("SUMMARY %s: router %0d port %0d %s %0d", test_name, r, p, LOSS_NAMES[k],
                     value);
        end
  endtask

  // Packets still inside a router that arrived there on the first link
  function automatic int unsigned queued_from_first(input int unsigned router);
    int unsigned count;
    count = 0;
    foreach (fabric.sent[i]) begin
      hmk_fabric_track state;
      if (!crosses_group(fabric.sent[i])) continue;
      state = fabric.track[fabric.sent[i].id];
      if (state.router == router && state.arrival_port == GROUP_FIRST && state.exit_slot < 0)
        count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Figures and checks after the drain
  // ---------------------------------------------------------------------------

  function automatic void report_links(input string label);
    string phase_names[PHASES];
    phase_names = '{"before the cut", "from the cut to the return of the link", "after the return"};
    for (int r = GROUP_NEAR; r <= GROUP_FAR; r++)
      for (int p = GROUP_FIRST; p <= GROUP_SECOND; p++) begin
        int unsigned s;
        int unsigned total;
        s = slot_of(r, p);
        total = 0;
        for (int k = 0; k < PHASES; k++) begin
          total += vc0_heads[s][k];
          $display("SUMMARY %s: router %0d port %0d sent %0d VC0 packets %s", label, r, p,
                   vc0_heads[s][k], phase_names[k]);
        end
        $display("FIGURE %s_vc0_packets_router%0d_port%0d %0d", label, r, p, total);
      end
  endfunction

  // Longest VC0 wait from the ingress pins to the tail at the endpoint, for
  // all packets and by the phase in which they entered
  function automatic void report_waits(input string label);
    longint unsigned longest      [PHASES + 1];
    longint unsigned sum;
    int unsigned     count        [PHASES + 1];
    hmk_top_packet   slowest;
    string           phase_names  [PHASES];
    phase_names = '{"before_cut", "cut_to_return", "after_return"};
    for (int k = 0; k <= PHASES; k++) begin
      longest[k] = 0;
      count[k] = 0;
    end
    sum = 0;
    slowest = null;
    foreach (fabric.sent[i]) begin
      hmk_top_packet   packet;
      longint unsigned waited;
      int unsigned     entered;
      packet = fabric.sent[i];
      if (!crosses_group(packet) || packet.delivered != 1 || packet.truncated ||
          packet.rx_pin_cycle == NO_CYCLE)
        continue;
      waited = fabric.track[packet.id].delivered_cycle - packet.rx_pin_cycle;
      entered = 0;
      for (int k = 1; k < PHASES; k++) if (packet.rx_pin_cycle >= phase_start[k]) entered = k;
      sum += waited;
      count[PHASES]++;
      count[entered]++;
      if (waited > longest[entered]) longest[entered] = waited;
      if (waited > longest[PHASES]) begin
        longest[PHASES] = waited;
        slowest = packet;
      end
    end
    $display("FIGURE %s_vc0_delivered %0d", label, count[PHASES]);
    $display("FIGURE %s_vc0_longest_wait_cycles %0d", label, longest[PHASES]);
    if (count[PHASES] != 0)
      $display("FIGURE %s_vc0_mean_wait_cycles %0.1f", label, real'(sum) / count[PHASES]);
    for (int k = 0; k < PHASES; k++)
      $display("FIGURE %s_vc0_longest_wait_entered_%s_cycles %0d (%0d packets)", label,
               phase_names[k], longest[k], count[k]);
    if (slowest != null)
      $display("SUMMARY %s: longest VC0 wait %s, entered at cycle %0d", label, slowest.describe(),
               slowest.rx_pin_cycle);
  endfunction

  // Every packet lost or cut must be one that the cut put at risk, and the
  // loss counters of the two routers must cover them
  task automatic loss_ledger(input string label, output int unsigned lost,
                             output int unsigned counted);
    int unsigned cut;
    lost = 0;
    cut = 0;
    foreach (fabric.sent[i]) begin
      hmk_top_packet packet;
      packet = fabric.sent[i];
      if (packet.fate != FATE_DELIVER || (packet.delivered == 1 && !packet.truncated)) continue;
      lost++;
      if (packet.truncated) cut++;
    end
    read_losses(counted, 1);
    $display("FIGURE %s_vc0_lost %0d", label, lost);
    $display("FIGURE %s_vc0_cut_with_end_mark %0d", label, cut);
    $display("FIGURE %s_loss_counters_sum %0d", label, counted);
    if (lost > counted)
      fail($sformatf("%s: %0d packets lost or cut, %0d counted", label, lost, counted));
  endtask

  // ---------------------------------------------------------------------------
  // The test
  // ---------------------------------------------------------------------------

  // Traffic runs across the group in both directions. The first link is cut
  // in both directions, in one, or shortly, then brought back, and the
  // routers re-enable it where it died.
  task automatic test_group(input group_cut_e kind);
    int unsigned     packet_timeout;
    int unsigned     ignored;
    int unsigned     lost;
    int unsigned     counted;
    longint unsigned cut;
    longint unsigned masked       [2];
    longint unsigned up_again     [2];
    longint unsigned live_again   [2];
    longint unsigned first_moved  [2];
    longint unsigned move_bound;
    longint unsigned hold_until;
    longint unsigned left_up;
    logic     [31:0] value;
    logic     [31:0] deaths       [2];
    logic     [31:0] replays      [2];
    int unsigned     unknown_sum;
    int unsigned     queued_sum;

    if (!$value$plusargs("packet_timeout=%d", packet_timeout)) packet_timeout = HELD_TIMEOUT;
    for (int s = 0; s < BENCH_SLOTS; s++) permutation[s] = -1;
    retrain_allowed = kind != GROUP_SHORT;
    group_risk = 0;
    phase_start[0] = 0;
    bring_up(0, packet_timeout);
    for (int r = GROUP_NEAR; r <= GROUP_FAR; r++) begin
      local_read(r, port_reg(GROUP_FIRST, LINK_DEATH), value);
      local_read(r, port_reg(GROUP_FIRST, LINK_REPLAY), value);
      local_read(r, port_reg(GROUP_FIRST, LINK_RETRAIN), value);
    end
    read_losses(ignored, 0);

    start_group_traffic();
    wait_cycles(window_cycles);

    // Cut
    phase = 1;
    phase_start[1] = cycle;
    if (kind != GROUP_SHORT) begin
      mark_group_risk();
      group_risk = 1;

      // From here on VC0 of the group may leave on either link, and the
      // order check decides
      fabric.router_model[GROUP_NEAR].flap_port = GROUP_FIRST;
      fabric.router_model[GROUP_FAR].flap_port = GROUP_FIRST;
    end
    queued_sum = queued_from_first(GROUP_NEAR) + queued_from_first(GROUP_FAR);
    $display("SUMMARY %s: %0d and %0d VC0 packets inside routers 0 and 1 from the first link at the cut",
             test_name, queued_from_first(GROUP_NEAR), queued_from_first(GROUP_FAR));
    cut = cycle;
    serdes_cut[1][slot_of(GROUP_NEAR, GROUP_FIRST)] = 1;
    if (kind != GROUP_ONEWAY) serdes_cut[1][slot_of(GROUP_FAR, GROUP_FIRST)] = 1;

    if (kind == GROUP_SHORT) begin
      wait_cycles(SHORT_CUT_CYCLES);
      serdes_cut[1][slot_of(GROUP_NEAR, GROUP_FIRST)] = 0;
      serdes_cut[1][slot_of(GROUP_FAR, GROUP_FIRST)] = 0;
      $display("FIGURE %s_cut_cycles %0d", test_name, SHORT_CUT_CYCLES);

      // Both ends stay live through the death time and after it
      while (cycle < cut + 2 * DEATH_CYCLES + SETTLE_CYCLES)
        for (int r = GROUP_NEAR; r <= GROUP_FAR; r++) begin
          local_read(r, port_reg(GROUP_FIRST, PORT_STATUS), value);
          if (!value[PORT_STATUS_LIVE])
            fail($sformatf("short cut: router %0d port %0d status %08h", r, GROUP_FIRST, value));
        end
      phase = 2;
      phase_start[2] = cycle;
    end else begin
      fork
        wait_status(GROUP_NEAR, PORT_STATUS_MASKED,
                    cut + 2 * DEATH_CYCLES + SETTLE_CYCLES + POLL_SLACK, masked[0]);
        wait_status(GROUP_FAR, PORT_STATUS_MASKED,
                    cut + 2 * DEATH_CYCLES + SETTLE_CYCLES + POLL_SLACK, masked[1]);
      join
      for (int r = 0; r < 2; r++) begin
        if (masked[r] == NO_CYCLE) fail($sformatf("cut: router %0d port %0d never masked", r,
                                                  GROUP_FIRST));
        else $display("FIGURE %s_cut_to_mask_router%0d_cycles %0d", test_name, r, masked[r] - cut);
      end

      // The far router decides the death of a one-way cut toward it, and the
      // near router leaves up on its INIT and masks the port S cycles later
      if (kind == GROUP_ONEWAY) begin
        left_up = init_arrival[slot_of(GROUP_NEAR, GROUP_FIRST)];
        if (left_up == NO_CYCLE) fail("one-way cut: no INIT from the far router reached router 0");
        else if (masked[0] != NO_CYCLE) begin
          $display("FIGURE %s_leave_to_mask_router0_cycles %0d", test_name, masked[0] - left_up);
          if (masked[0] + 8 < left_up + SETTLE_CYCLES ||
              masked[0] > left_up + SETTLE_CYCLES + MASK_CYCLES + POLL_SLACK)
            fail($sformatf("one-way cut: router 0 masked %0d cycles after it left up, expected %0d",
                           masked[0] - left_up, SETTLE_CYCLES));
        end
      end

      // Packets of the replay windows, counted while the link is down
      wait_cycles(WALK_CYCLES);
      unknown_sum = 0;
      for (int r = GROUP_NEAR; r <= GROUP_FAR; r++) begin
        local_read(r, port_reg(GROUP_FIRST, LINK_REPLAY_UNKNOWN), value);
        unknown_sum += value[7:0];
        $display("SUMMARY %s: router %0d port %0d LINK_REPLAY_UNKNOWN %0d while dead", test_name,
                 r, GROUP_FIRST, value[7:0]);
      end
      $display("FIGURE %s_replay_window_packets_at_death %0d", test_name, unknown_sum);
      if (unknown_sum == 0) fail("set-up: no packet in either replay window at the death");

      // The group moves VC0 once the port has settled. Toward a one-way death
      // the packet timer of a committed packet can hold it longer.
      move_bound = DEATH_CYCLES + MASK_CYCLES + OPEN_CYCLES + MOVE_SLACK +
          (SETTLE_CYCLES > packet_timeout_cycles + FORWARD_LIMIT ?
           SETTLE_CYCLES : packet_timeout_cycles + FORWARD_LIMIT);
      if (kind == GROUP_ONEWAY) move_bound += SETTLE_CYCLES;
      hold_until = cut + move_bound + 600;
      while (cycle < hold_until) @(posedge clk);
      group_risk = 0;
      for (int r = 0; r < 2; r++) begin
        first_moved[r] = first_vc0_head[slot_of(r, GROUP_SECOND)][1];
        if (first_moved[r] == NO_CYCLE) begin
          fail($sformatf("cut: no VC0 packet of router %0d took port %0d", r, GROUP_SECOND));
          continue;
        end
        $display("FIGURE %s_cut_to_second_link_router%0d_cycles %0d", test_name, r,
                 first_moved[r] - cut);
        if (first_moved[r] > cut + move_bound)
          fail($sformatf("cut: router %0d moved VC0 to port %0d %0d cycles after the cut, bound %0d",
                         r, GROUP_SECOND, first_moved[r] - cut, move_bound));
      end

      // Retrain, then re-enable at both ends
      serdes_cut[1][slot_of(GROUP_NEAR, GROUP_FIRST)] = 0;
      serdes_cut[1][slot_of(GROUP_FAR, GROUP_FIRST)] = 0;
      fork
        wait_status(GROUP_NEAR, PORT_STATUS_LINK_UP, cycle + 4 * SETTLE_CYCLES, up_again[0]);
        wait_status(GROUP_FAR, PORT_STATUS_LINK_UP, cycle + 4 * SETTLE_CYCLES, up_again[1]);
      join
      for (int r = 0; r < 2; r++) begin
        local_read(r, port_reg(GROUP_FIRST, PORT_STATUS), value);
        if (up_again[r] == NO_CYCLE || !value[PORT_STATUS_MASKED] || value[PORT_STATUS_LIVE])
          fail($sformatf("retrain: router %0d port %0d status %08h, expected up and masked", r,
                         GROUP_FIRST, value));
        local_read(r, port_reg(GROUP_FIRST, LINK_REPLAY_UNKNOWN), value);
        if (value[7:0] != 0)
          fail($sformatf("retrain: router %0d LINK_REPLAY_UNKNOWN %0d after the link came up", r,
                         value[7:0]));
      end
      $display("FIGURE %s_restore_to_up_cycles %0d", test_name,
               (up_again[0] > up_again[1] ? up_again[0] : up_again[1]) - hold_until);
      for (int r = GROUP_NEAR; r <= GROUP_FAR; r++)
        local_write(r, port_reg(GROUP_FIRST, PORT_CTRL), PORT_CTRL_REENABLE);
      fork
        wait_status(GROUP_NEAR, PORT_STATUS_LIVE, cycle + SETTLE_CYCLES, live_again[0]);
        wait_status(GROUP_FAR, PORT_STATUS_LIVE, cycle + SETTLE_CYCLES, live_again[1]);
      join
      for (int r = 0; r < 2; r++)
        if (live_again[r] == NO_CYCLE)
          fail($sformatf("re-enable: router %0d port %0d not live", r, GROUP_FIRST));
      phase = 2;
      phase_start[2] = cycle;
    end

    wait_cycles(window_cycles);
    drain(test_name);
    check_rest(test_name);

    // Counters of the first link
    for (int r = GROUP_NEAR; r <= GROUP_FAR; r++) begin
      local_read(r, port_reg(GROUP_FIRST, LINK_DEATH), deaths[r]);
      local_read(r, port_reg(GROUP_FIRST, LINK_REPLAY), replays[r]);
      local_read(r, port_reg(GROUP_FIRST, LINK_RETRAIN), value);
      $display("SUMMARY %s: router %0d port %0d LINK_DEATH %0d, LINK_REPLAY %0d, LINK_RETRAIN %0d",
               test_name, r, GROUP_FIRST, deaths[r], replays[r], value);
    end
    report_links(test_name);
    report_waits(test_name);
    loss_ledger(test_name, lost, counted);

    case (kind)
      GROUP_DEATH: begin
        if (deaths[0] != 1 || deaths[1] != 1)
          fail($sformatf("death: LINK_DEATH %0d and %0d, expected 1 at both ends", deaths[0],
                         deaths[1]));
      end
      GROUP_ONEWAY: begin
        if (deaths[0] != 0 || deaths[1] != 1)
          fail($sformatf("one-way cut: LINK_DEATH %0d at router 0 and %0d at router 1, expected 0 and 1",
                         deaths[0], deaths[1]));
      end
      default: begin
        if (replays[0] + replays[1] == 0) fail("short cut: no replay on either side");
        if (lost != 0 || counted != 0)
          fail($sformatf("short cut: %0d packets lost and %0d counted, expected none", lost,
                         counted));
        if (deaths[0] != 0 || deaths[1] != 0)
          fail($sformatf("short cut: LINK_DEATH %0d and %0d", deaths[0], deaths[1]));
      end
    endcase

    // VC0 leaves the first link only at a death and comes back after the
    // re-enable, in both directions
    for (int r = GROUP_NEAR; r <= GROUP_FAR; r++) begin
      int unsigned first_slot;
      int unsigned second_slot;
      first_slot  = slot_of(r, GROUP_FIRST);
      second_slot = slot_of(r, GROUP_SECOND);
      if (vc0_heads[first_slot][0] == 0)
        fail($sformatf("set-up: router %0d sent no VC0 on port %0d before the cut", r, GROUP_FIRST));
      if (kind == GROUP_SHORT) begin
        if (vc0_heads[second_slot][0] + vc0_heads[second_slot][1] + vc0_heads[second_slot][2] != 0)
          fail($sformatf("short cut: router %0d sent VC0 on port %0d", r, GROUP_SECOND));
      end else begin
        if (vc0_heads[first_slot][2] == 0)
          fail($sformatf("re-enable: router %0d sent no VC0 on port %0d after it", r, GROUP_FIRST));
      end
    end
    if (queued_sum == 0) fail("set-up: no VC0 packet queued behind the first link at the cut");
  endtask
