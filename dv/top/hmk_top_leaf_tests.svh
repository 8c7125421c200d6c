// =============================================================================
// hmk_top_leaf_tests.svh
// Upsets in reset leaves and restart flops
// =============================================================================

  // ---------------------------------------------------------------------------
  // Copy flips
  // ---------------------------------------------------------------------------

  // A request holds the copy to invert, or -1. Every request is applied when
  // flip_event fires, and the copy is rewritten at the next rising edge.
  event                                          flip_event;
  int                                            leaf_flip   [`HMK_CORE_LEAVES];
  int                                            restart_flip[NUM_PORTS][`HMK_RESTART_LEAVES];
  logic [NUM_PORTS-1:0][`HMK_RESTART_LEAVES-1:0] restart_out;

  // Flips made, and flips seen by the voters at the next edge
  int unsigned                                   flips_made;
  int unsigned                                   flips_seen;
  logic [`HMK_CORE_LEAVES-1:0]                   leaf_mismatch;
  logic [NUM_PORTS-1:0][`HMK_RESTART_LEAVES-1:0] restart_mismatch;

  always @(posedge clk) flips_seen += $countones(leaf_mismatch) + $countones(restart_mismatch);

  initial begin
    foreach (leaf_flip[k]) leaf_flip[k] = -1;
    foreach (restart_flip[p, l]) restart_flip[p][l] = -1;
  end

  for (genvar k = 0; k < `HMK_CORE_LEAVES; k++) begin : gen_leaf_flip
    assign leaf_mismatch[k] = `HMK_CORE_LEAF_MISMATCH(k);

    always @(flip_event) begin
      if (leaf_flip[k] >= 0) begin
        `HMK_CORE_LEAF_COPY(k, leaf_flip[k]) = ~`HMK_CORE_LEAF_COPY(k, leaf_flip[k]);
        leaf_flip[k] = -1;
        flips_made++;
      end
    end
  end

  assign restart_out[0]      = '0;
  assign restart_mismatch[0] = '0;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : gen_restart_flip
    for (genvar l = 0; l < `HMK_RESTART_LEAVES; l++) begin : gen_leaf
      assign restart_out[p][l]      = `HMK_RESTART_OUT(p, l);
      assign restart_mismatch[p][l] = `HMK_RESTART_MISMATCH(p, l);

      always @(flip_event) begin
        if (restart_flip[p][l] >= 0) begin
          `HMK_RESTART_COPY(p, l, restart_flip[p][l]) =
              ~`HMK_RESTART_COPY(p, l, restart_flip[p][l]);
          restart_flip[p][l] = -1;
          flips_made++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watchers
  // ---------------------------------------------------------------------------

  bit          leaf_watch;
  int unsigned leaf_reset_cycles;
  int unsigned leaf_restart_cycles;
  int unsigned leaf_down_cycles;
  bit          leaf_reads_on;
  bit          leaf_reads_done;

  always @(posedge clk) begin
    if (leaf_watch) begin
      if (`HMK_CORE_LEAF_OUT !== '1) leaf_reset_cycles++;
      if (restart_out !== '0) leaf_restart_cycles++;
      for (int p = 1; p < NUM_PORTS; p++) if (!endpoint_up[p]) leaf_down_cycles++;
    end
  end

  // APB reads of a written register, so that a reset of hmk_mgmt shows
  task automatic start_leaf_reads(input logic [31:0] expected);
    leaf_reads_on   = 1;
    leaf_reads_done = 0;
    fork
      begin
        while (leaf_reads_on) begin
          apb.read_expect(NONMINIMAL_BIAS, expected, "upset_leaves NONMINIMAL_BIAS");
          wait_cycles(5 + $urandom % 20);
        end
        leaf_reads_done = 1;
      end
    join_none
  endtask

  task automatic stop_leaf_reads();
    leaf_reads_on = 0;
    while (!leaf_reads_done) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Flips in normal operation
  // ---------------------------------------------------------------------------

  // Every copy of every core reset leaf, or of every restart flop, is inverted
  // once in random order, 20 to 40 cycles apart, with APB reads running
  task automatic flip_every_copy(input bit restart_flops, input logic [31:0] bias,
                                 output int unsigned flips);
    int unsigned targets[$];
    int unsigned pick;
    int unsigned swap;

    if (restart_flops) begin
      for (int p = 1; p < NUM_PORTS; p++)
        for (int l = 0; l < `HMK_RESTART_LEAVES; l++)
          for (int c = 0; c < 3; c++) targets.push_back((p * `HMK_RESTART_LEAVES + l) * 3 + c);
    end else begin
      for (int k = 0; k < `HMK_CORE_LEAVES; k++)
        for (int c = 0; c < 3; c++) targets.push_back(k * 3 + c);
    end
    for (int i = targets.size() - 1; i > 0; i--) begin
      pick = $urandom % (i + 1);
      swap = targets[i];
      targets[i] = targets[pick];
      targets[pick] = swap;
    end

    start_leaf_reads(bias);
    foreach (targets[i]) begin
      @(posedge clk);
      #1;
      if (restart_flops)
        restart_flip[targets[i]/3/`HMK_RESTART_LEAVES][targets[i]/3%`HMK_RESTART_LEAVES] =
            targets[i] % 3;
      else leaf_flip[targets[i]/3] = targets[i] % 3;
      ->flip_event;
      wait_cycles(20 + $urandom % 21);
    end
    stop_leaf_reads();
    flips = targets.size();
  endtask

  // VOTE_CORRECTED is cleared only by a write, so each check takes the
  // difference of two reads
  task automatic read_votes(output int unsigned votes);
    logic [31:0] value;
    apb.read(VOTE_CORRECTED, value);
    votes = value;
  endtask

  // Leaf flips are not counted, and each restart flop flip counts once
  task automatic flip_normal(input string label, input logic [31:0] bias);
    int unsigned flips;
    int unsigned votes_start;
    int unsigned votes_end;

    read_votes(votes_start);
    flip_every_copy(0, bias, flips);
    read_votes(votes_end);
    $display("SUMMARY %s: %0d leaf copy flips, VOTE_CORRECTED up by %0d", label, flips,
             votes_end - votes_start);
    if (votes_end != votes_start)
      fail($sformatf("%s: VOTE_CORRECTED up by %0d after %0d leaf flips, expected 0", label,
                     votes_end - votes_start, flips));

    votes_start = votes_end;
    flip_every_copy(1, bias, flips);
    read_votes(votes_end);
    $display("SUMMARY %s: %0d restart copy flips, VOTE_CORRECTED up by %0d", label, flips,
             votes_end - votes_start);
    if (votes_end - votes_start != flips)
      fail($sformatf("%s: VOTE_CORRECTED up by %0d after %0d restart flips", label,
                     votes_end - votes_start, flips));
  endtask

  // ---------------------------------------------------------------------------
  // Flips in a port restart
  // ---------------------------------------------------------------------------

  // A restart is written and sampled every cycle until 20 cycles after it
  // ends. With flips, one copy of both restart flops and of the port leaf is
  // inverted in the first and the last restart cycle, and one copy of both
  // restart flops in the cycle after.
  task automatic restart_port(input int unsigned port, input bit flips, input string label,
                              output longint unsigned offset, output int unsigned length);
    longint unsigned first;
    int unsigned     high;
    int unsigned     rises;
    int unsigned     trailing;
    bit              previous;
    bit              now_high;
    int              stage;

    fork
      apb.write(port_reg(port, PORT_CTRL), PORT_CTRL_RESTART);
    join_none
    first    = NO_CYCLE;
    high     = 0;
    rises    = 0;
    trailing = 0;
    previous = 0;
    for (int n = 0; n < 400 && trailing < 20; n++) begin
      @(posedge clk);
      #1;
      now_high = restart_out[port][0];

      // Cycle checks
      if (restart_out[port][1] !== now_high)
        fail($sformatf("%s: restart flops of port %0d read %b", label, port, restart_out[port]));
      if (`HMK_CORE_LEAF_OUT !== '1)
        fail($sformatf("%s: core reset leaves %b in a restart of port %0d", label,
                       `HMK_CORE_LEAF_OUT, port));
      for (int p = 1; p < NUM_PORTS; p++)
      if (p != port && restart_out[p] !== '0)
        fail($sformatf("%s: port %0d in restart with port %0d", label, p, port));
      if (now_high) begin
        high++;
        if (!previous) rises++;
        if (first == NO_CYCLE) first = cycle;
        if (link_tx_valid[port] !== 1'b0)
          fail($sformatf("%s: link_tx_valid[%0d] %b in restart cycle %0d", label, port,
                         link_tx_valid[port], high));
      end else if (first != NO_CYCLE) begin
        trailing++;
      end

      // Flips in the first, last and following cycle
      stage = -1;
      if (now_high && high == 1) stage = 0;
      else if (now_high && high == RESTART_CYCLES) stage = 1;
      else if (!now_high && previous) stage = 2;
      if (flips && stage >= 0) begin
        restart_flip[port][0] = (port + stage) % 3;
        restart_flip[port][1] = (port + stage + 1) % 3;
        if (stage < 2) leaf_flip[`HMK_PORT_LEAF(port)] = (port + stage + 2) % 3;
        ->flip_event;
      end
      previous = now_high;
    end

    offset = (first == NO_CYCLE) ? NO_CYCLE : first - apb.last_setup_cycle;
    length = high;
    if (first == NO_CYCLE) fail($sformatf("%s: restart of port %0d never seen", label, port));
    if (rises > 1)
      fail($sformatf("%s: restart of port %0d in %0d separate runs", label, port, rises));
    if (high != RESTART_CYCLES)
      fail($sformatf("%s: restart of port %0d lasted %0d cycles, expected %0d", label, port, high,
                     RESTART_CYCLES));
  endtask

  // Restart of each port without flips, cycles from the write to its start
  longint unsigned restart_reference[NUM_PORTS];

  // The flipped restart must start as the reference one did and add three to
  // VOTE_CORRECTED, one for each cycle with a wrong restart copy
  task automatic check_flipped_restart(input string label, input int unsigned port,
                                       input longint unsigned offset, input int unsigned votes);
    $display("SUMMARY %s: port %0d restart from %0d cycles after the write, %0d without flips, VOTE_CORRECTED up by %0d",
             label, port, offset, restart_reference[port], votes);
    if (offset != restart_reference[port])
      fail($sformatf("%s: flipped restart of port %0d began %0d cycles after the write, %0d without flips",
                     label, port, offset, restart_reference[port]));
    if (votes != 3)
      fail($sformatf("%s: VOTE_CORRECTED up by %0d in a flipped restart of port %0d, expected 3",
                     label, votes, port));
  endtask

  // Each port is restarted at idle once without flips and once with them
  task automatic restart_flips(input string label);
    longint unsigned offset;
    int unsigned     length;
    int unsigned     votes_start;
    int unsigned     votes_end;

    for (int port = 1; port < NUM_PORTS; port++) begin
      read_votes(votes_start);
      restart_port(port, 0, label, restart_reference[port], length);
      wait_port_live(port, label);
      wait_links_up(label);
      wait_cycles(200);
      read_votes(votes_end);
      if (votes_end != votes_start)
        fail($sformatf("%s: VOTE_CORRECTED up by %0d in a restart of port %0d without flips",
                       label, votes_end - votes_start, port));

      votes_start = votes_end;
      restart_port(port, 1, label, offset, length);
      wait_port_live(port, label);
      wait_links_up(label);
      wait_cycles(200);
      read_votes(votes_end);
      check_flipped_restart(label, port, offset, votes_end - votes_start);
    end
  endtask

  // Each port is restarted with flips under traffic. Packets to and from the
  // port may be lost, and every loss must be counted by the router or by the
  // endpoint link.
  task automatic restart_traffic_flips(input string label);
    longint unsigned offset;
    int unsigned     length;
    int unsigned     votes_start;
    int unsigned     votes_end;
    int unsigned     losses;
    int unsigned     counted;

    start_background();
    wait_cycles(1000);
    for (int port = 1; port < NUM_PORTS; port++) begin
      risk_port = port;
      scoreboard.mark_at_risk(port);
      read_votes(votes_start);
      restart_port(port, 1, label, offset, length);
      wait_port_live(port, label);
      wait_links_up(label);
      recovered_cycle = cycle;
      risk_port = -2;
      wait_cycles(300);
      read_votes(votes_end);
      check_flipped_restart(label, port, offset, votes_end - votes_start);
    end
    traffic_on = 0;
    drain(label);
    check_delivery(label, lost_total);
    read_loss_counters(losses);
    counted = losses + sum(endpoint_replay_truncated) + sum(endpoint_tx_cut) +
        sum(endpoint_rx_close);
    $display("SUMMARY %s: %0d packets lost or cut in the restarts, %0d counted", label,
             lost_total, counted);
    if (lost_total > counted)
      fail($sformatf("%s: %0d packets lost but only %0d counted", label, lost_total, counted));
  endtask

  // ---------------------------------------------------------------------------
  // Flips in a core reset
  // ---------------------------------------------------------------------------

  // The pin is held low for low_edges edges at idle. One copy of every leaf is
  // inverted in the cycle before the reset, its first and last cycles and the
  // cycle after it, and one copy of every restart flop in the first and last
  // cycles. Entry, exit and length must be those of a reset without flips.
  task automatic core_reset_flips(input string label, input int unsigned low_edges);
    int unsigned                       first_low;
    int unsigned                       pin_rise;
    int unsigned                       unit_first_low;
    int unsigned                       unit_first_high;
    int unsigned                       unit_low;
    int unsigned                       expected_length;
    int unsigned                       restart_after;
    int                                stage;
    logic        [`HMK_CORE_LEAVES-1:0] leaves;
    logic        [31:0]                value;

    expected_length = (low_edges - 1 > CORE_RESET_MIN) ? low_edges - 1 : CORE_RESET_MIN;
    first_low       = 0;
    pin_rise        = 0;
    unit_first_low  = 0;
    unit_first_high = 0;
    unit_low        = 0;
    restart_after   = 0;
    @(posedge clk);
    rst_core_n <= 1'b0;
    for (int edge_number = 1; edge_number <= low_edges + expected_length + 20; edge_number++) begin
      @(posedge clk);
      if (!rst_core_n && first_low == 0) first_low = edge_number;
      if (rst_core_n && first_low != 0 && pin_rise == 0) pin_rise = edge_number;
      rst_core_n <= (edge_number >= low_edges);
      #1;
      leaves = `HMK_CORE_LEAF_OUT;

      // Every leaf in or out of reset together, transmitters silent in reset
      if (leaves !== '1 && leaves !== '0)
        fail($sformatf("%s: core reset leaves read %b", label, leaves));
      if (leaves !== '1) begin
        unit_low++;
        if (unit_first_low == 0) unit_first_low = edge_number;
        if (unit_first_high != 0) fail($sformatf("%s: core reset entered again", label));
        if (link_tx_valid !== '0)
          fail($sformatf("%s: link_tx_valid %b in core reset cycle %0d", label, link_tx_valid,
                         unit_low));
      end else if (unit_first_low != 0 && unit_first_high == 0) begin
        unit_first_high = edge_number;
      end
      if (unit_first_high != 0 && restart_out !== '0) restart_after++;

      // Flips before, in the first and last cycles of, and after the reset
      stage = -1;
      if (edge_number + 2 == first_low + CORE_ENTRY_CYCLES) stage = 0;
      else if (leaves === '0 && unit_low == 1) stage = 1;
      else if (leaves === '0 && unit_low == expected_length) stage = 2;
      else if (unit_first_high == edge_number) stage = 3;
      if (stage >= 0) begin
        for (int k = 0; k < `HMK_CORE_LEAVES; k++) leaf_flip[k] = (k + stage) % 3;
        if (stage == 1 || stage == 2)
          for (int p = 1; p < NUM_PORTS; p++)
            for (int l = 0; l < `HMK_RESTART_LEAVES; l++) restart_flip[p][l] = (p + l + stage) % 3;
        ->flip_event;
      end
    end
    model.reset_config();

    $display("SUMMARY %s: pin low at %0d edges, reset from edge %0d to %0d (%0d cycles), pin fell at edge %0d and rose at %0d",
             label, low_edges, unit_first_low, unit_first_high, unit_low, first_low, pin_rise);
    if (unit_first_low + 1 != first_low + CORE_ENTRY_CYCLES)
      fail($sformatf("%s: reset took effect %0d cycles after the pin fell, expected %0d", label,
                     unit_first_low + 1 - first_low, CORE_ENTRY_CYCLES));
    if (unit_low != expected_length)
      fail($sformatf("%s: reset lasted %0d cycles, expected %0d", label, unit_low,
                     expected_length));
    if (low_edges - 1 > CORE_RESET_MIN && unit_first_high + 1 != pin_rise + CORE_EXIT_CYCLES)
      fail($sformatf("%s: reset ended %0d cycles after the pin rose, expected %0d", label,
                     unit_first_high + 1 - pin_rise, CORE_EXIT_CYCLES));
    if (unit_first_high != unit_first_low + unit_low)
      fail($sformatf("%s: reset ended at edge %0d, not after %0d cycles", label, unit_first_high,
                     unit_low));
    if (restart_after != 0)
      fail($sformatf("%s: a port in restart in %0d cycles after the reset", label, restart_after));

    // Whether a repair in the last reset cycle is counted is not specified
    apb.read_expect(NONMINIMAL_BIAS, NONMINIMAL_BIAS_RESET, {label, " NONMINIMAL_BIAS"});
    apb.read(VOTE_CORRECTED, value);
    $display("SUMMARY %s: VOTE_CORRECTED %0d after the reset", label, value);
    wait_links_up(label);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  task automatic test_upset_leaves();
    int unsigned restart_lost;

    check_reset_paths();
    flips_made = 0;
    flips_seen = 0;
    program_tables();
    apb.write(NONMINIMAL_BIAS, 32'd3);
    start_background();
    wait_cycles(1000);

    // Normal operation under traffic, then at idle
    leaf_reset_cycles   = 0;
    leaf_restart_cycles = 0;
    leaf_down_cycles    = 0;
    leaf_watch          = 1;
    flip_normal("upset_leaves traffic", 32'd3);
    traffic_on = 0;
    drain("upset_leaves traffic");
    check_delivery("upset_leaves traffic", lost_total);
    if (lost_total != 0) fail($sformatf("upset_leaves: %0d packets lost under traffic", lost_total));
    flip_normal("upset_leaves idle", 32'd3);
    leaf_watch = 0;
    $display("SUMMARY upset_leaves: %0d cycles of core reset, %0d of restart, %0d port cycles with a link down",
             leaf_reset_cycles, leaf_restart_cycles, leaf_down_cycles);
    if (leaf_reset_cycles != 0)
      fail($sformatf("upset_leaves: core reset leaves low in %0d cycles", leaf_reset_cycles));
    if (leaf_restart_cycles != 0)
      fail($sformatf("upset_leaves: a restart flop set in %0d cycles", leaf_restart_cycles));
    if (leaf_down_cycles != 0)
      fail($sformatf("upset_leaves: links down for %0d port cycles", leaf_down_cycles));

    // Port restarts at idle, then traffic
    restart_flips("upset_leaves restart");
    start_background();
    wait_cycles(2000);
    drain("upset_leaves after restarts");
    check_delivery("upset_leaves after restarts", lost_total);
    if (lost_total != 0) fail($sformatf("upset_leaves: %0d packets lost", lost_total));
    apb.read_expect(NONMINIMAL_BIAS, 32'd3, "upset_leaves NONMINIMAL_BIAS after the restarts");
    check_counters("upset_leaves", 1);

    // Port restarts under traffic
    restart_traffic_flips("upset_leaves restart traffic");
    restart_lost = lost_total;

    // Core resets at idle, ended by the pin and by the length counter
    core_reset_flips("upset_leaves long reset", CORE_RESET_MIN + 20);
    core_reset_flips("upset_leaves short reset", RESET_CYCLES);
    start_background();
    wait_cycles(2000);
    drain("upset_leaves after resets");
    check_delivery("upset_leaves after resets", lost_total);
    if (lost_total != restart_lost)
      fail($sformatf("upset_leaves: %0d packets lost after the resets", lost_total - restart_lost));

    // Core reset under traffic, whose packets in flight may be lost
    start_background();
    wait_cycles(1000);
    risk_port = -1;
    scoreboard.mark_at_risk(-1);
    core_reset_flips("upset_leaves traffic reset", RESET_CYCLES);
    recovered_cycle = cycle;
    risk_port = -2;
    wait_cycles(1000);
    drain("upset_leaves traffic reset");
    check_delivery("upset_leaves traffic reset", lost_total);
    credit_probe(1, 4, "upset_leaves");

    // A flip that misses the voter would make every check above pass
    $display("SUMMARY upset_leaves: %0d copy flips made, %0d seen by the voters", flips_made,
             flips_seen);
    if (flips_seen != flips_made)
      fail($sformatf("bench: %0d copy flips made, %0d seen by the voters", flips_made, flips_seen));
  endtask

  `HMK_TOP_TEST("top_upset_leaves", test_upset_leaves())
