// =============================================================================
// hmk_fault_tb.sv
// Unit testbench for hmk_fault
// =============================================================================

module hmk_fault_tb;
  import hmk_pkg::*;

  localparam int unsigned P = NUM_PORTS;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MASK_LIMIT = 16;
  localparam int unsigned RESTART_CYCLES = 16;
  localparam int unsigned TIMEOUT_SLACK = 62;

  // Reset values as listed in the register map
  localparam int unsigned SPEC_PACKET_TIMEOUT = 2048;
  localparam int unsigned SPEC_HEARTBEAT_PERIOD = 64;
  localparam int unsigned SPEC_ESCAPE_WAIT = 64;
  localparam int unsigned SPEC_COST_SHIFT = 1;
  localparam int unsigned SPEC_NONMINIMAL_BIAS = 8;
  localparam int unsigned SPEC_SCRUB_INTERVAL = 1024;
  localparam int unsigned SPEC_MAINT_WAIT = 16;

  logic                      clk;
  logic                      rst_n;
  logic                      cfg_we;
  cfg_t                      cfg_wmask;
  cfg_t                      cfg_wdata;
  logic [P-1:0]              port_restart;
  logic [P-1:0]              port_reenable;
  logic [P-1:0]              port_masked;
  logic [P-1:0]              port_dead;
  logic [P-1:0]              port_up;
  logic [P-1:0]              port_restarting;
  logic                      vote_corrected;

  logic [P-1:0]              link_up;
  logic [P-1:0]              link_dead;
  logic [P-1:0]              restart_req;
  logic [P-1:0]              restart_seen;
  logic [P-1:0]              restart_next_seen;
  logic [P-1:0][NUM_VCS-1:0] busy;
  logic [P-1:0][NUM_VCS-1:0] forward;
  logic [P-1:0][NUM_VCS-1:0] hold;
  logic [P-1:0][NUM_VCS-1:0] truncate;

  logic [P-1:0]                           claim;
  logic [P-1:0][PORT_W-1:0]               claim_port;
  logic [P-1:0][NUM_VCS-1:0][HELD_W-1:0]  held_in;
  logic [P-1:0]                           vc0_release;
  logic [P-1:0]                           vc0_owned;
  logic [P-1:0]                           route_no_port;
  logic [P-1:0][1:0]                      dead_heads;
  logic [P-1:0]                           no_port_event;

  hmk_cfg_if cfg_bus ();
  hmk_port_ctrl_if port_bus[P] ();
  hmk_timeout_if timeout_bus[P] ();

  int unsigned errors;
  int unsigned cycle;
  string       test_name;
  int unsigned seed;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < P; p++) begin : g_bus
    assign port_bus[p].link_up      = link_up[p];
    assign port_bus[p].link_dead    = link_dead[p];
    assign port_bus[p].link_retrain = 1'b0;
    assign port_bus[p].restart_req  = restart_req[p];
    assign port_bus[p].held         = held_in[p];
    assign timeout_bus[p].vc0_claim = claim[p];
    assign timeout_bus[p].vc0_claim_port = claim_port[p];
    assign restart_seen[p]          = port_bus[p].restart;
    assign restart_next_seen[p]     = port_bus[p].restart_next;
    assign timeout_bus[p].busy      = busy[p];
    assign timeout_bus[p].forward   = forward[p];
    assign timeout_bus[p].hold      = hold[p];
    assign truncate[p]              = timeout_bus[p].truncate;
  end

  logic [P-1:0]             vc0_spend;
  logic [P-1:0]             vc0_return;
  logic [P-1:0][2:0]        vc0_refund;
  logic [P-1:0]             vc0_load;
  logic [P-1:0][HELD_W-1:0] vc0_held;
  logic                     unit_upset;

  hmk_fault u_fault (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_bus),
      .port           (port_bus),
      .timeout        (timeout_bus),
      .cfg_we         (cfg_we),
      .cfg_wmask      (cfg_wmask),
      .cfg_wdata      (cfg_wdata),
      .port_restart   (port_restart),
      .port_reenable  (port_reenable),
      .upset_corrected(unit_upset),
      .vc0_spend      (vc0_spend),
      .vc0_return     (vc0_return),
      .vc0_load       (vc0_load),
      .vc0_held       (vc0_held),
      .vc0_release    (vc0_release),
      .vc0_owned      (vc0_owned),
      .vc0_refund     (vc0_refund),
      .route_no_port  (route_no_port),
      .dead_heads     (dead_heads),
      .no_port_event  (no_port_event),
      .port_masked    (port_masked),
      .port_dead      (port_dead),
      .port_up        (port_up),
      .port_restarting(port_restarting),
      .vote_corrected (vote_corrected)
  );

  // ---------------------------------------------------------------------------
  // Clock, watchdog and helpers
  // ---------------------------------------------------------------------------

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s: watchdog expired", test_name);
      $fatal(1);
    end
  end

  task automatic fail(input string why);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, why);
  endtask

  task automatic step(input int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic cfg_t spec_reset();
    cfg_t value;
    value             = '0;
    value.port_enable = '1;
    for (int p = 0; p < P; p++) value.link_group[p] = PORT_W'(p);
    value.packet_timeout   = TIMEOUT_W'(SPEC_PACKET_TIMEOUT);
    value.heartbeat_period = 8'(SPEC_HEARTBEAT_PERIOD);
    value.escape_wait      = TIMEOUT_W'(SPEC_ESCAPE_WAIT);
    value.cost_shift       = 3'(SPEC_COST_SHIFT);
    value.nonminimal_bias  = COST_W'(SPEC_NONMINIMAL_BIAS);
    value.scrub_interval   = TIMEOUT_W'(SPEC_SCRUB_INTERVAL);
    value.maint_wait       = 8'(SPEC_MAINT_WAIT);
    return value;
  endfunction

  task automatic write_config(input cfg_t mask, input cfg_t data);
    cfg_we    = 1'b1;
    cfg_wmask = mask;
    cfg_wdata = data;
    step();
    cfg_we    = 1'b0;
    cfg_wmask = '0;
    cfg_wdata = '0;
  endtask

  task automatic set_timeout(input int unsigned value);
    cfg_t mask;
    cfg_t data;
    mask                = '0;
    data                = '0;
    mask.packet_timeout = '1;
    data.packet_timeout = TIMEOUT_W'(value);
    write_config(mask, data);
    step(2);
  endtask

  task automatic reset_all();
    rst_n         = 1'b0;
    cfg_we        = 1'b0;
    cfg_wmask     = '0;
    cfg_wdata     = '0;
    port_restart  = '0;
    port_reenable = '0;
    link_up       = '0;
    link_dead     = '0;
    restart_req   = '0;
    busy          = '0;
    forward       = '0;
    hold          = '0;
    unit_upset    = 1'b0;
    vc0_spend     = '0;
    vc0_return    = '0;
    vc0_refund    = '0;
    vc0_load      = '0;
    vc0_held      = '0;
    claim         = '0;
    claim_port    = '0;
    held_in       = '0;
    vc0_release   = '0;
    vc0_owned     = '0;
    route_no_port = '0;
    dead_heads    = '0;
    step(4);
    rst_n = 1'b1;
    step(2);
  endtask

  // ---------------------------------------------------------------------------
  // Field list of cfg_t, offsets from the least significant bit
  // ---------------------------------------------------------------------------

  localparam int unsigned FIELDS = 13;

  function automatic cfg_t field_mask(input int unsigned field);
    cfg_t mask;
    mask = '0;
    unique case (field)
      0: mask.port_enable = '1;
      1: mask.edge_port = '1;
      2: mask.link_group[0] = '1;
      3: mask.link_group[P-1] = '1;
      4: mask.packet_timeout = '1;
      5: mask.heartbeat_period = '1;
      6: mask.escape_wait = '1;
      7: mask.cost_shift = '1;
      8: mask.nonminimal_bias = '1;
      9: mask.scrub_interval = '1;
      10: mask.maint_wait = '1;
      11: mask.active_epoch = 1'b1;
      default: mask.vc0_hold = 1'b1;
    endcase
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration: reset values, field writes, forced copy flips
  // ---------------------------------------------------------------------------

  task automatic force_copy(input int unsigned copy, input cfg_t value);
    unique case (copy)
      0: force u_fault.u_config.copy_q[0] = value;
      1: force u_fault.u_config.copy_q[1] = value;
      default: force u_fault.u_config.copy_q[2] = value;
    endcase
  endtask

  task automatic release_copy(input int unsigned copy);
    unique case (copy)
      0: release u_fault.u_config.copy_q[0];
      1: release u_fault.u_config.copy_q[1];
      default: release u_fault.u_config.copy_q[2];
    endcase
  endtask

  task automatic test_config();
    cfg_t expected;
    cfg_t mask;
    cfg_t data;
    cfg_t flipped;
    int   bit_index;
    int   seen;

    expected = spec_reset();
    if (cfg_bus.cfg !== expected)
      fail($sformatf("reset config %h, expected %h", cfg_bus.cfg, expected));

    // One field per write, the rest unchanged
    for (int f = 0; f < FIELDS; f++) begin
      mask = field_mask(f);
      for (int w = 0; w < $bits(cfg_t); w += 32) data[w+:32] = $urandom();
      write_config(mask, data);
      expected = (expected & ~mask) | (data & mask);
      if (cfg_bus.cfg !== expected)
        fail($sformatf("field %0d write, cfg %h expected %h", f, cfg_bus.cfg, expected));
    end

    // Flip one bit of each field in each copy
    for (int f = 0; f < FIELDS; f++) begin
      mask = field_mask(f);
      for (int copy = 0; copy < 3; copy++) begin
        do bit_index = $urandom_range($bits(cfg_t) - 1); while (!mask[bit_index]);
        flipped = cfg_bus.cfg;
        flipped[bit_index] = ~flipped[bit_index];
        // A half-cycle force looks like an upset, caught by exactly one edge
        force_copy(copy, flipped);
        #1;
        if (cfg_bus.cfg !== expected)
          fail($sformatf("field %0d copy %0d: flip seen at output", f, copy));
        #3;
        release_copy(copy);
        seen = 0;
        step();
        for (int c = 0; c < 3; c++) begin
          if (cfg_bus.cfg !== expected)
            fail($sformatf("field %0d copy %0d: output changed", f, copy));
          if (vote_corrected) seen++;
          step();
        end
        if (seen != 1)
          fail($sformatf("field %0d copy %0d: vote_corrected pulsed %0d times", f, copy, seen));
        for (int c = 0; c < 3; c++) begin
          if (u_fault.u_config.copy_q[c] !== expected) begin
            fail($sformatf("field %0d copy %0d: copy %0d not repaired", f, copy, c));
          end
        end
        if (vote_corrected) fail("vote_corrected still high after repair");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Link state: death, mask, re-enable, restart, forced flips
  // ---------------------------------------------------------------------------

  task automatic expect_live(input logic [P-1:0] expected, input string where);
    if (cfg_bus.port_live !== expected) begin
      fail($sformatf("%s: port_live %b expected %b", where, cfg_bus.port_live, expected));
    end
  endtask

  task automatic test_link();
    logic [P-1:0] live;
    int           latency;
    int           length;
    int           p;
    int           seen;

    // Links come up, every enabled port is live
    link_up = '1;
    step(3);
    live = '1;
    expect_live(live, "all up");
    if (port_masked !== '0 || port_dead !== '0) fail("masked or dead after bring-up");

    for (int round = 0; round < 2 * P; round++) begin
      p = 1 + (round % (P - 1));

      // Death decision
      link_dead[p] = 1'b1;
      step();
      link_dead[p] = 1'b0;
      link_up[p]   = 1'b0;
      latency      = 1;
      while (cfg_bus.port_live[p] && latency <= MASK_LIMIT + 4) begin
        step();
        latency++;
      end
      if (latency > MASK_LIMIT) fail($sformatf("port %0d masked after %0d cycles", p, latency));
      live[p] = 1'b0;
      step(2);
      expect_live(live, "after death");
      if (!port_masked[p] || !port_dead[p]) fail($sformatf("port %0d not masked and dead", p));

      // Re-enable while the link is down has no effect
      port_reenable[p] = 1'b1;
      step();
      port_reenable[p] = 1'b0;
      step(2);
      if (!port_masked[p]) fail($sformatf("port %0d unmasked while link down", p));

      // Link back up: no longer dead, still masked
      link_up[p] = 1'b1;
      step(4);
      if (port_dead[p]) fail($sformatf("port %0d still dead with link up", p));
      if (!port_masked[p]) fail($sformatf("port %0d unmasked without re-enable", p));
      expect_live(live, "link up, masked");

      // Re-enable
      port_reenable[p] = 1'b1;
      step();
      port_reenable[p] = 1'b0;
      step(3);
      if (port_masked[p]) fail($sformatf("port %0d still masked after re-enable", p));
      live[p] = 1'b1;
      expect_live(live, "after re-enable");

      // Restart from management or from the buffer
      if (round % 2 == 0) port_restart[p] = 1'b1;
      else restart_req[p] = 1'b1;
      step();
      port_restart[p] = 1'b0;
      restart_req[p]  = 1'b0;
      length          = 0;
      while (restart_seen[p] && length < 4 * RESTART_CYCLES) begin
        if (cfg_bus.port_live[p] && length > 1) fail($sformatf("port %0d live during restart", p));
        if (!port_restarting[p]) fail("port_restarting low during restart");
        length++;
        step();
      end
      if (length != RESTART_CYCLES) begin
        fail($sformatf("port %0d restart lasted %0d cycles, expected %0d", p, length, RESTART_CYCLES
             ));
      end
      step(2);
      expect_live(live, "after restart");
    end

    // Disabled port is not live
    begin
      cfg_t mask;
      cfg_t data;
      mask             = '0;
      data             = '0;
      mask.port_enable = '1;
      data.port_enable = ~P'(2);
      write_config(mask, data);
      step(2);
      live[1] = 1'b0;
      expect_live(live, "port 1 disabled");
      data.port_enable = '1;
      write_config(mask, data);
      step(2);
      live[1] = 1'b1;
      expect_live(live, "port 1 enabled");
    end

    // Flip the mask bit of port 1 in each copy
    for (int copy = 0; copy < 3; copy++) begin
      // The mask bit leads the state record
      logic [$bits(u_fault.g_port[1].state_q)-1:0] value;
      value        = u_fault.g_port[1].state_q;
      value[$left(value)] = ~value[$left(value)];
      unique case (copy)
        0: force u_fault.g_port[1].u_state.copy_q[0] = value;
        1: force u_fault.g_port[1].u_state.copy_q[1] = value;
        default: force u_fault.g_port[1].u_state.copy_q[2] = value;
      endcase
      #1;
      if (port_masked[1]) fail($sformatf("state copy %0d flip seen at port_masked", copy));
      #3;
      unique case (copy)
        0: release u_fault.g_port[1].u_state.copy_q[0];
        1: release u_fault.g_port[1].u_state.copy_q[1];
        default: release u_fault.g_port[1].u_state.copy_q[2];
      endcase
      seen = 0;
      step();
      for (int c = 0; c < 3; c++) begin
        if (port_masked[1]) fail($sformatf("state copy %0d flip masked the port", copy));
        if (vote_corrected) seen++;
        step();
      end
      if (seen != 1)
        fail($sformatf("state copy %0d flip: vote_corrected pulsed %0d times", copy, seen));
      expect_live(live, "after state flip");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Packet timeout
  // ---------------------------------------------------------------------------

  // Idle the VC, then keep it busy from a random phase and measure the cycles
  // from the last restarting cycle to the truncate pulse
  task automatic measure_timeout(input int unsigned p, input int unsigned v,
                                 input int unsigned limit, input int unsigned idle,
                                 input bit use_hold, output int elapsed);
    int unsigned waited;
    busy[p][v] = 1'b0;
    step(idle);
    busy[p][v]    = 1'b1;
    forward[p][v] = 1'b1;
    if (use_hold) begin
      hold[p][v] = 1'b1;
      forward[p][v] = 1'b0;
      waited = 0;
      while (waited < 3 * limit + 100) begin
        if (truncate[p][v]) fail($sformatf("port %0d vc %0d truncated under hold", p, v));
        step();
        waited++;
      end
      hold[p][v] = 1'b1;
    end
    step();
    forward[p][v] = 1'b0;
    hold[p][v]    = 1'b0;
    elapsed       = 1;
    while (!truncate[p][v] && elapsed < int'(limit) + 10 * int'(TIMEOUT_SLACK)) begin
      if (truncate != '0) fail("truncate on another VC");
      step();
      elapsed++;
    end
    if (!truncate[p][v]) elapsed = -1;
    busy[p][v] = 1'b0;
    step(2);
  endtask

  task automatic test_timeout();
    int          elapsed;
    int unsigned limits  [6];
    int unsigned p;
    int unsigned v;
    limits = '{2048, 1, 33, 100, 2051, 4000};

    // Every prescaler phase is tried for each limit
    for (int i = 0; i < 6; i++) begin
      int shortest;
      int longest;
      shortest = 1 << 30;
      longest  = 0;
      set_timeout(limits[i]);
      for (int trial = 0; trial < 34; trial++) begin
        p = $urandom_range(P - 1);
        v = $urandom_range(NUM_VCS - 1);
        measure_timeout(p, v, limits[i], 1 + trial, 1'b0, elapsed);
        if (elapsed < int'(limits[i]) || elapsed > int'(limits[i] + TIMEOUT_SLACK)) begin
          fail($sformatf("timeout %0d: truncated after %0d cycles", limits[i], elapsed));
        end
        if (elapsed < shortest) shortest = elapsed;
        if (elapsed > longest) longest = elapsed;
      end
      $display("timeout %0d: truncated after %0d to %0d cycles", limits[i], shortest, longest);
    end

    // Held packets are never truncated, and get a full timeout once released
    set_timeout(SPEC_PACKET_TIMEOUT);
    for (int trial = 0; trial < 3; trial++) begin
      p = $urandom_range(P - 1);
      v = $urandom_range(NUM_VCS - 1);
      measure_timeout(p, v, SPEC_PACKET_TIMEOUT, $urandom_range(1, 40), 1'b1, elapsed);
      if (elapsed < int'(SPEC_PACKET_TIMEOUT) || elapsed > int'(SPEC_PACKET_TIMEOUT + TIMEOUT_SLACK)) begin
        fail($sformatf("after hold: truncated after %0d cycles", elapsed));
      end
    end

    // Forwarded flits keep restarting the timer
    set_timeout(200);
    busy[2][1] = 1'b1;
    for (int c = 0; c < 3000; c++) begin
      forward[2][1] = (c % 150 == 0);
      if (truncate != '0) fail("truncated while flits are forwarded");
      step();
    end
    forward[2][1] = 1'b0;
    busy[2][1]    = 1'b0;

    // Zero disables the timeout
    set_timeout(0);
    busy = '1;
    for (int c = 0; c < 5000; c++) begin
      if (truncate != '0) fail("truncated with timeout disabled");
      step();
    end
    busy = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Core reset in mid-operation
  // ---------------------------------------------------------------------------

  task automatic test_reset();
    cfg_t mask;
    cfg_t data;
    link_up = '1;
    step(3);
    mask                  = '0;
    data                  = '0;
    mask.heartbeat_period = '1;
    data.heartbeat_period = 8'd9;
    write_config(mask, data);
    link_dead[1] = 1'b1;
    port_restart[2] = 1'b1;
    busy = '1;
    step();
    link_dead[1] = 1'b0;
    port_restart[2] = 1'b0;
    step(3);
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    if (cfg_bus.cfg !== spec_reset()) fail("config not back to reset values");
    if (port_masked != '0 || port_restarting != '0 || port_dead != '0)
      fail("link state not cleared");
    if (restart_seen != '0) fail("restart still driven after reset");
    step(2);
    expect_live('1, "after core reset");
    busy = '0;
  endtask

  // ---------------------------------------------------------------------------
  // VC0 return to a re-enabled group link
  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // VC0 across a link group
  // ---------------------------------------------------------------------------

  // The group opens two cycles after its last port is settled, and
  // the registered state adds up to two more
  localparam int SETTLE_RUN = 2;
  localparam int OPEN_SLACK = 3;

  // Settle time at the reset HEARTBEAT_PERIOD
  localparam int SETTLE_SPEC = 8 * SPEC_HEARTBEAT_PERIOD + 256;

  task automatic set_groups(input int unsigned first, input int unsigned last,
                            input int unsigned group);
    cfg_t mask;
    cfg_t data;
    mask = '0;
    data = '0;
    for (int p = first; p <= last; p++) begin
      mask.link_group[p] = '1;
      data.link_group[p] = PORT_W'(group);
    end
    write_config(mask, data);
  endtask

  task automatic set_enable(input int unsigned port, input bit value);
    cfg_t mask;
    cfg_t data;
    mask = '0;
    data = '0;
    mask.port_enable[port] = 1'b1;
    data.port_enable[port] = value;
    write_config(mask, data);
  endtask

  task automatic pulse_spend(input int unsigned port, input int unsigned count);
    repeat (count) begin
      vc0_spend[port] = 1'b1;
      step();
    end
    vc0_spend[port] = 1'b0;
  endtask

  task automatic pulse_return(input int unsigned port, input int unsigned count);
    repeat (count) begin
      vc0_return[port] = 1'b1;
      step();
    end
    vc0_return[port] = 1'b0;
  endtask

  // Cycles until the group opens, or -1
  task automatic wait_open(input int unsigned group, input int limit, output int waited);
    waited = 0;
    while (cfg_bus.vc0_closing[group] && waited <= limit) begin
      step();
      waited++;
    end
    if (cfg_bus.vc0_closing[group]) waited = -1;
  endtask

  // The close must be visible no later than the live change of the port
  task automatic expect_close(input string label, input int unsigned port,
                              input int unsigned group, input bit live_after);
    int waited;
    waited = 0;
    while (cfg_bus.port_live[port] != live_after && waited < 10) begin
      step();
      waited++;
      if (cfg_bus.port_live[port] == live_after && !cfg_bus.vc0_closing[group])
        fail($sformatf("%s: port %0d changed live before group %0d closed", label, port, group));
    end
    if (cfg_bus.port_live[port] != live_after)
      fail($sformatf("%s: port %0d live did not change", label, port));
    if (!cfg_bus.vc0_closing[group]) fail($sformatf("%s: group %0d not closed", label, group));
  endtask

  task automatic expect_open(input string label, input int unsigned group, input int low,
                             input int high);
    int waited;
    wait_open(group, high + 20, waited);
    if (waited < 0) fail($sformatf("%s: group %0d never opened", label, group));
    else if (waited < low || waited > high)
      fail($sformatf("%s: group %0d opened after %0d cycles, expected %0d to %0d", label, group,
                     waited, low, high));
  endtask

  // Group 1 holds ports 1 and 2. Port 2 dies with VC0 flits outstanding on
  // both ports. The death closes the group for the settle time, and VC0
  // goes back to port 2 only after a re-enable and the credits of port 1.
  task automatic test_vc0_return();
    int waited;
    set_groups(1, 2, 1);
    link_up = '1;
    step(3);
    pulse_spend(1, 2);
    pulse_spend(2, 3);

    // A packet owns output VC0 of port 2 when it dies
    vc0_owned[2] = 1'b1;
    link_dead[2] = 1'b1;
    link_up[2]   = 1'b0;
    expect_close("death", 2, 1, 1'b0);
    if ((cfg_bus.vc0_closing & ~P'(2)) != '0) fail("death closed another group");
    if (!cfg_bus.port_dead[2]) fail("death: port_dead not raised");
    pulse_return(1, 2);

    // Closed past the settle time while the packet is committed to port 2
    step(SETTLE_SPEC + 40);
    if (!cfg_bus.vc0_closing[1]) fail("death: opened while a packet owned VC0 of the dead port");
    vc0_owned[2] = 1'b0;
    expect_open("death, packet cut", 1, SETTLE_RUN, SETTLE_RUN + OPEN_SLACK);

    // Without a committed packet the group opens at the settle time. The
    // link comes back with an empty peer buffer.
    link_up[2]   = 1'b1;
    link_dead[2] = 1'b0;
    vc0_load[2]  = 1'b1;
    step();
    vc0_load[2] = 1'b0;
    step(4);
    port_reenable[2] = 1'b1;
    step();
    port_reenable[2] = 1'b0;
    step(8);
    if (cfg_bus.vc0_closing[1]) fail("re-enable with nothing outstanding: still closed");
    link_dead[2] = 1'b1;
    link_up[2]   = 1'b0;
    expect_close("second death", 2, 1, 1'b0);
    wait_open(1, SETTLE_SPEC + 20, waited);
    if (waited < 0) fail("second death: group never opened");
    else if (waited + 6 < SETTLE_SPEC || waited > SETTLE_SPEC + SETTLE_RUN + OPEN_SLACK)
      fail($sformatf("second death: opened %0d cycles after the close, settle time %0d", waited,
                     SETTLE_SPEC));

    // Port 2 retrains with three VC0 flits still held by its neighbor, and
    // stays masked
    link_dead[2] = 1'b0;
    link_up[2]   = 1'b1;
    vc0_load[2]  = 1'b1;
    vc0_held[2]  = HELD_W'(3);
    step();
    vc0_load[2] = 1'b0;
    vc0_held[2] = '0;
    step(4);
    if (cfg_bus.vc0_closing != '0) fail("group closed before the re-enable");

    // The group is closed no later than the cycle port 2 becomes live
    pulse_spend(1, 4);
    port_reenable[2] = 1'b1;
    step();
    port_reenable[2] = 1'b0;
    expect_close("re-enable", 2, 1, 1'b1);
    if ((cfg_bus.vc0_closing & ~P'(2)) != '0) fail("re-enable closed another group");

    // Every flit outstanding on either port is waited for
    for (int i = 0; i < 4; i++) begin
      step(20);
      if (!cfg_bus.vc0_closing[1]) fail($sformatf("opened with %0d flits left on port 1", 4 - i));
      pulse_return(1, 1);
    end
    for (int i = 0; i < 3; i++) begin
      step(20);
      if (!cfg_bus.vc0_closing[1]) fail($sformatf("opened with %0d flits left on port 2", 3 - i));
      pulse_return(2, 1);
    end
    expect_open("after the last credit", 1, SETTLE_RUN, SETTLE_RUN + OPEN_SLACK);
  endtask

  // VC0 flits that the output queue drops are refunded and leave the
  // outstanding count, also when a credit returns in the same cycle
  task automatic test_vc0_refund();
    set_groups(1, 2, 1);
    link_up = '1;
    step(3);
    pulse_spend(1, 6);
    if (u_fault.vc0_q.outstanding[1] != HELD_W'(6))
      fail($sformatf("outstanding %0d after six spends", u_fault.vc0_q.outstanding[1]));
    vc0_refund[1] = 3'd2;
    vc0_return[1] = 1'b1;
    step();
    vc0_refund[1] = 3'd1;
    vc0_spend[1]  = 1'b1;
    step();
    vc0_spend[1]  = 1'b0;
    vc0_return[1] = 1'b0;
    vc0_refund[1] = 3'd1;
    step();
    vc0_refund[1] = '0;
    step();
    if (u_fault.vc0_q.outstanding[1] != HELD_W'(1))
      fail($sformatf("outstanding %0d, expected 1", u_fault.vc0_q.outstanding[1]));
    vc0_refund[1] = 3'd2;
    step();
    vc0_refund[1] = 3'd1;
    step();
    vc0_refund[1] = '0;
    step();
    if (u_fault.vc0_q.outstanding[1] != '0)
      fail($sformatf("outstanding %0d after extra refunds, expected 0",
                     u_fault.vc0_q.outstanding[1]));
  endtask

  // Every change of the live set closes the group, a death included. A link
  // that leaves up keeps it closed until it is up again.
  task automatic test_group_close();
    int waited;
    set_groups(1, 2, 1);
    set_groups(3, 4, 3);
    link_up = '1;
    step(4);
    if (cfg_bus.vc0_closing != '0) fail("closed after the group write settled");

    set_enable(2, 1'b0);
    expect_close("PORT_ENABLE cleared", 2, 1, 1'b0);
    if (cfg_bus.vc0_closing[3]) fail("PORT_ENABLE cleared: group 3 closed");
    expect_open("PORT_ENABLE cleared", 1, 0, SETTLE_RUN + OPEN_SLACK);

    set_enable(2, 1'b1);
    expect_close("PORT_ENABLE set", 2, 1, 1'b1);
    expect_open("PORT_ENABLE set", 1, 0, SETTLE_RUN + OPEN_SLACK);

    // Peer restart or one-way failure seen by the peer: the link retrains
    // without a death here
    link_up[1] = 1'b0;
    expect_close("retrain", 1, 1, 1'b0);
    step(200);
    if (!cfg_bus.vc0_closing[1]) fail("retrain: group opened while the link was down");
    link_up[1] = 1'b1;
    expect_open("retrain", 1, 0, SETTLE_RUN + OPEN_SLACK);
    if (port_masked[1]) fail("retrain: port masked");

    // The link of a restarted port is down until it trains again
    port_restart[2] = 1'b1;
    link_up[2]      = 1'b0;
    step();
    port_restart[2] = 1'b0;
    expect_close("port restart", 2, 1, 1'b0);
    step(RESTART_CYCLES + 100);
    if (!cfg_bus.vc0_closing[1]) fail("port restart: group opened before the link was up");
    link_up[2] = 1'b1;
    expect_open("port restart", 1, 0, SETTLE_RUN + OPEN_SLACK);
    if (!cfg_bus.port_live[2]) fail("port 2 not live after its restart");

    // A group write closes every group. A group waits for the ports it had
    // and the ports it gained, and no other.
    pulse_spend(4, 2);
    pulse_spend(7, 1);
    set_groups(4, 4, 1);
    if (!cfg_bus.vc0_closing[1] || !cfg_bus.vc0_closing[3] || !cfg_bus.vc0_closing[5])
      fail($sformatf("group write: closing %b", cfg_bus.vc0_closing));
    step(SETTLE_RUN + OPEN_SLACK + 2);
    if (cfg_bus.vc0_closing[5] || cfg_bus.vc0_closing[6])
      fail($sformatf("group write: groups 5 and 6 wait for port 7, closing %b",
                     cfg_bus.vc0_closing));
    step(30);
    if (!cfg_bus.vc0_closing[1]) fail("group write: group 1 opened before its new port drained");
    if (!cfg_bus.vc0_closing[3]) fail("group write: group 3 opened before its old port drained");
    pulse_return(4, 2);
    expect_open("group write, new member", 1, SETTLE_RUN, SETTLE_RUN + OPEN_SLACK);
    if (cfg_bus.vc0_closing[3]) fail("group write: group 3 still closed after port 4 drained");
    pulse_return(7, 1);

    // A death closes its group
    link_dead[3] = 1'b1;
    link_up[3]   = 1'b0;
    expect_close("death", 3, 3, 1'b0);
    step(100);
    if (!cfg_bus.vc0_closing[3]) fail("death: group 3 opened within the settle time");
    if (cfg_bus.vc0_closing[1]) fail("death: group 1 closed");

    wait_open(3, SETTLE_SPEC + 20, waited);
    if (waited < 0) fail("death: group 3 never opened");
  endtask

  // A head that claims a VC0 output of the group at the close keeps it closed,
  // and its own flits are waited for
  task automatic test_group_claim();
    set_groups(1, 2, 1);
    link_up = '1;
    step(3);
    pulse_spend(1, 4);

    // Input 5 claims port 1, input 6 claims port 3 of another group
    claim[5]      = 1'b1;
    claim_port[5] = PORT_W'(1);
    claim[6]      = 1'b1;
    claim_port[6] = PORT_W'(3);
    step();
    set_enable(2, 1'b0);
    expect_close("claim", 2, 1, 1'b0);
    pulse_return(1, 4);
    step(10);
    if (!cfg_bus.vc0_closing[1]) fail("opened while a claim was held");

    // The claimed head is granted and its claim ends a cycle later
    pulse_spend(1, 1);
    claim[5] = 1'b0;
    step(10);
    if (!cfg_bus.vc0_closing[1]) fail("opened before the claimed head was credited");
    pulse_return(1, 1);
    expect_open("claim", 1, SETTLE_RUN, SETTLE_RUN + OPEN_SLACK);
    claim[6] = 1'b0;
  endtask

  // Flits sent after the close by a head granted in the close cycle, or by a
  // packet already under way, are waited for like the rest. The route unit
  // keeps new VC0 heads, path-addressed ones included, out of the group.
  task automatic test_group_path();
    set_groups(1, 2, 1);
    link_up = '1;
    step(3);
    pulse_spend(1, 3);
    set_enable(2, 1'b0);
    expect_close("path", 2, 1, 1'b0);
    pulse_spend(1, 2);
    pulse_return(1, 4);
    step(20);
    if (!cfg_bus.vc0_closing[1]) fail("path: opened with a flit sent after the close left");
    pulse_return(1, 1);
    expect_open("path", 1, SETTLE_RUN, SETTLE_RUN + OPEN_SLACK);
  endtask

  // A port out of up for the settle time is masked and dead, as after a
  // death, unless it was masked when its link left up. A link back within
  // the settle time leaves the port alone.
  task automatic test_settle();
    int down;
    link_up = '1;
    step(3);

    link_up[1] = 1'b0;
    step(SETTLE_SPEC - 10);
    link_up[1] = 1'b1;
    step(3);
    if (port_masked[1] || port_dead[1]) fail("port 1 masked by a short loss of link");

    link_up[2] = 1'b0;
    down = 0;
    while (!port_masked[2] && down < 2 * SETTLE_SPEC) begin
      step();
      down++;
    end
    if (!port_masked[2] || !port_dead[2])
      fail($sformatf("port 2 masked %b dead %b after %0d cycles down", port_masked[2],
                     port_dead[2], down));
    else if (down + 2 < SETTLE_SPEC || down > SETTLE_SPEC + 2)
      fail($sformatf("port 2 masked %0d cycles after it left up, settle time %0d", down,
                     SETTLE_SPEC));
    link_up[2] = 1'b1;
    step(3);
    if (!port_masked[2] || port_dead[2] || cfg_bus.port_live[2])
      fail("port 2 back up: expected masked, not dead, not live");
    link_up[2] = 1'b0;
    step(SETTLE_SPEC + 10);
    if (port_dead[2]) fail("port 2 marked dead again while masked");
    link_up[2] = 1'b1;
    step(2);
    port_reenable[2] = 1'b1;
    step();
    port_reenable[2] = 1'b0;
    step(3);
    if (port_masked[2] || !cfg_bus.port_live[2]) fail("port 2 not live after its re-enable");

    // The settle time follows HEARTBEAT_PERIOD
    begin
      cfg_t mask;
      cfg_t data;
      mask = '0;
      data = '0;
      mask.heartbeat_period = '1;
      data.heartbeat_period = 8'd16;
      write_config(mask, data);
    end
    link_up[3] = 1'b0;
    down = 0;
    while (!port_masked[3] && down < 2 * SETTLE_SPEC) begin
      step();
      down++;
    end
    if (down + 2 < 8 * 16 + 256 || down > 8 * 16 + 256 + 2)
      fail($sformatf("port 3 masked %0d cycles after it left up, expected %0d", down,
                     8 * 16 + 256));
  endtask

  // A port whose link leaves up holds VC0 arriving on the other ports of its
  // group until the VC0 flits it held have left
  task automatic test_inflow();
    set_groups(1, 3, 1);
    link_up = '1;
    step(3);
    if (cfg_bus.vc0_inflow_hold != '0) fail("inflow hold before any change");

    held_in[1][VC_CONTROL] = HELD_W'(4);
    held_in[1][2] = HELD_W'(9);
    link_up[1] = 1'b0;
    step(2);
    if (cfg_bus.vc0_inflow_hold !== P'(12))
      fail($sformatf("inflow hold %b, expected ports 2 and 3", cfg_bus.vc0_inflow_hold));
    held_in[1][VC_CONTROL] = '0;

    // Credits of another VC do not count
    for (int i = 0; i < 3; i++) begin
      step(5);
      vc0_release[1] = 1'b1;
      step();
      vc0_release[1] = 1'b0;
      if (cfg_bus.vc0_inflow_hold[2] !== 1'b1) fail($sformatf("released after %0d credits", i + 1));
    end
    step(5);
    vc0_release[1] = 1'b1;
    step();
    vc0_release[1] = 1'b0;
    step();
    if (cfg_bus.vc0_inflow_hold != '0)
      fail($sformatf("inflow hold %b after the fourth credit", cfg_bus.vc0_inflow_hold));

    // A restart flushes the buffer and ends the hold
    link_up[1] = 1'b1;
    step(2);
    held_in[2][VC_CONTROL] = HELD_W'(7);
    link_dead[2] = 1'b1;
    link_up[2] = 1'b0;
    step(2);
    if (!cfg_bus.vc0_inflow_hold[1] || !cfg_bus.vc0_inflow_hold[3] || cfg_bus.vc0_inflow_hold[2])
      fail($sformatf("death of port 2: inflow hold %b", cfg_bus.vc0_inflow_hold));
    held_in[2][VC_CONTROL] = '0;
    port_restart[2] = 1'b1;
    step();
    port_restart[2] = 1'b0;
    step(2);
    if (cfg_bus.vc0_inflow_hold != '0)
      fail($sformatf("inflow hold %b after the restart", cfg_bus.vc0_inflow_hold));
  endtask

  // Routing drops and heads dropped at the output share DROP_NO_PORT, and
  // none is lost when they meet
  task automatic test_no_port();
    int unsigned sent[P];
    int unsigned counted[P];
    for (int p = 0; p < P; p++) begin
      sent[p]    = 0;
      counted[p] = 0;
    end
    fork
      begin
        for (int c = 0; c < 2000; c++) begin
          for (int p = 0; p < P; p++) begin
            route_no_port[p] = ($urandom % 4) == 0;
            dead_heads[p] = ($urandom % 5 == 0) ? 2'(1 + $urandom % 2) : 2'd0;
            sent[p] += 32'(route_no_port[p]) + 32'(dead_heads[p]);
          end
          step();
        end
        route_no_port = '0;
        dead_heads    = '0;
      end
      begin
        for (int c = 0; c < 2200; c++) begin
          @(posedge clk);
          for (int p = 0; p < P; p++) counted[p] += 32'(no_port_event[p]);
        end
      end
    join
    for (int p = 0; p < P; p++) begin
      if (counted[p] != sent[p])
        fail($sformatf("port %0d: %0d drops counted, %0d sent", p, counted[p], sent[p]));
    end
    $display("FIGURE fault_no_port_events %0d", sent[1]);
  endtask

  // ---------------------------------------------------------------------------
  // Upsets under packet timing
  // ---------------------------------------------------------------------------

  // One copy of one voted register is flipped at a falling edge and released,
  // so it holds the flipped value until the next rising edge.
  localparam int GROUP_CONFIG = 0;
  localparam int GROUP_STATE = 1;
  localparam int GROUP_LIVE = 2;
  localparam int GROUP_SHARED = 3;
  localparam int GROUP_TIMER = 4;
  localparam int GROUP_UNIT = 5;
  localparam int GROUP_VC0 = 6;
  localparam int GROUP_RESTART = 7;
  localparam int GROUPS = 8;

  event         flip_event;
  int           flip_group;
  int           flip_port;
  int           flip_copy;
  int           flip_bit;
  logic [255:0] flip_value;
  bit           flip_enable;
  int           flips;
  int           flips_in_group[GROUPS];
  int           corrections;
  logic [P-1:0] live_expected;
  bit           live_check;

  `define FAULT_TB_FLIP(TARGET) \
    begin \
      flip_value = 256'(TARGET) ^ (256'(1) << (flip_bit % $bits(TARGET))); \
      force TARGET = flip_value[$bits(TARGET)-1:0]; \
      #1; \
      release TARGET; \
    end

  `define FAULT_TB_FLIP_COPY(BASE) \
    case (flip_copy) \
      0: `FAULT_TB_FLIP(BASE.copy_q[0]) \
      1: `FAULT_TB_FLIP(BASE.copy_q[1]) \
      default: `FAULT_TB_FLIP(BASE.copy_q[2]) \
    endcase

  for (genvar p = 0; p < P; p++) begin : g_flip
    always @(flip_event) begin
      if (flip_group == GROUP_TIMER && flip_port == p)
        `FAULT_TB_FLIP_COPY(u_fault.u_timeout.g_port[p].u_timer)
    end

    if (p > 0) begin : g_link
      always @(flip_event) begin
        if (flip_group == GROUP_STATE && flip_port == p)
          `FAULT_TB_FLIP_COPY(u_fault.g_port[p].u_state)
        if (flip_group == GROUP_RESTART && flip_port == p) begin
          if (flip_bit % 2 == 0) `FAULT_TB_FLIP_COPY(u_fault.g_port[p].g_restart[0].u_restart)
          else `FAULT_TB_FLIP_COPY(u_fault.g_port[p].g_restart[1].u_restart)
        end
      end
    end
  end

  always @(flip_event) begin
    if (flip_group == GROUP_CONFIG) `FAULT_TB_FLIP_COPY(u_fault.u_config)
    if (flip_group == GROUP_LIVE) `FAULT_TB_FLIP_COPY(u_fault.u_live)
    if (flip_group == GROUP_SHARED) `FAULT_TB_FLIP_COPY(u_fault.u_timeout.u_shared)
    if (flip_group == GROUP_VC0) `FAULT_TB_FLIP_COPY(u_fault.u_vc0)
    if (flip_group == GROUP_UNIT) begin
      unit_upset = 1'b1;
      @(negedge clk);
      unit_upset = 1'b0;
    end
  end

  // The next restart of every cycle is the restart of the cycle after
  logic [P-1:0] restart_next_last;
  logic [  1:0] reset_cycles = '0;

  always @(posedge clk) begin
    restart_next_last <= restart_next_seen;
    if (!rst_n && reset_cycles != 2'd3) reset_cycles <= reset_cycles + 2'd1;
    if (reset_cycles == 2'd3 && restart_seen !== restart_next_last)
      fail($sformatf("restart %b, next restart of the cycle before %b", restart_seen,
                     restart_next_last));
  end

  always @(posedge clk) begin
    if (rst_n && vote_corrected) corrections++;
    if (rst_n && live_check && cfg_bus.port_live !== live_expected)
      fail($sformatf("port_live %b expected %b", cfg_bus.port_live, live_expected));
  end

  initial begin
    forever begin
      @(negedge clk);
      if (flip_enable && rst_n) begin
        repeat ($urandom_range(3, 30)) @(negedge clk);
        if (flip_enable && rst_n) begin
          flip_group = $urandom_range(GROUPS - 1);
          flip_port = (flip_group == GROUP_STATE || flip_group == GROUP_RESTART) ?
              $urandom_range(1, P - 1) : $urandom_range(P - 1);
          flip_copy = $urandom_range(2);
          flip_bit = $urandom_range(1 << 30);
          flips++;
          flips_in_group[flip_group]++;
          ->flip_event;
        end
      end
    end
  end

  // The timeout limits of test_timeout must hold with upsets in every voted
  // register of the unit, and each upset is reported once.
  task automatic test_upset();
    int          elapsed;
    int unsigned limits  [3];
    limits  = '{2048, 33, 100};
    link_up = '1;
    step(3);
    live_expected = '1;
    live_check    = 1'b1;
    flip_enable   = 1'b1;
    for (int i = 0; i < 3; i++) begin
      set_timeout(limits[i]);
      for (int trial = 0; trial < 34; trial++) begin
        int unsigned p;
        int unsigned v;
        p = $urandom_range(P - 1);
        v = $urandom_range(NUM_VCS - 1);
        measure_timeout(p, v, limits[i], 1 + trial, trial % 8 == 0, elapsed);
        if (elapsed < int'(limits[i]) || elapsed > int'(limits[i] + TIMEOUT_SLACK))
          fail($sformatf("timeout %0d: truncated after %0d cycles", limits[i], elapsed));
      end
    end

    // A death and a re-enable still act within their bounds
    link_dead[3] = 1'b1;
    live_check   = 1'b0;
    step();
    link_dead[3] = 1'b0;
    link_up[3]   = 1'b0;
    step(MASK_LIMIT);
    if (cfg_bus.port_live[3] || !port_masked[3]) fail("port 3 not masked after death");
    link_up[3] = 1'b1;
    step(4);
    if (!port_masked[3]) fail("port 3 unmasked without re-enable");
    port_reenable[3] = 1'b1;
    step();
    port_reenable[3] = 1'b0;
    step(4);
    if (port_masked[3] || !cfg_bus.port_live[3]) fail("port 3 not live after re-enable");
    live_check  = 1'b1;
    flip_enable = 1'b0;
    step(40);

    $display("flips %0d, per group %p, corrections %0d", flips, flips_in_group, corrections);
    if (corrections != flips)
      fail($sformatf("%0d flips but vote_corrected pulsed %0d times", flips, corrections));
    for (int g = 0; g < GROUPS; g++) begin
      if (flips_in_group[g] == 0) fail($sformatf("no flip in group %0d", g));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    errors      = 0;
    cycle       = 0;
    flips       = 0;
    corrections = 0;
    flip_enable = 1'b0;
    live_check  = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fault_config";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_all();

    unique case (test_name)
      "fault_config":  test_config();
      "fault_link":    test_link();
      "fault_timeout": test_timeout();
      "fault_reset":   test_reset();
      "fault_upset":   test_upset();
      "fault_vc0_return": test_vc0_return();
      "fault_vc0_refund": test_vc0_refund();
      "fault_group_close": test_group_close();
      "fault_group_claim": test_group_claim();
      "fault_group_path": test_group_path();
      "fault_inflow": test_inflow();
      "fault_no_port": test_no_port();
      "fault_settle": test_settle();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    step(5);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
