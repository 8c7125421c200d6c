// =============================================================================
// hmk_top_guard_tests.svh
// Reset synchronizer, flush and management upset tests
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

  // Each flop of the core and APB synchronizers is flipped once under
  // traffic and APB reads. No packet may be lost, no counter cleared and no
  // register returned to its reset value.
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
        if (dut.rst_n !== 1'b1) core_low++;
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
    reads_on = 0;
    while (!reads_done) @(posedge clk);
    wait_cycles(10);
    watching = 0;
    note("reset_upset: flips done");

    traffic_on = 0;
    drain("reset_upset");
    check_delivery("reset_upset", lost_total);
    apb.read(VOTE_CORRECTED, value);
    $display("SUMMARY reset_upset: %0d synchronizer flops flipped, core reset low %0d cycles, APB reset low %0d cycles, %0d packets lost, VOTE_CORRECTED %0d",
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

  // Port 1 sends one long packet to port 2 while port 3 streams to port 2 on
  // another VC, so the packet's later flits are stored. Once its head has left
  // the router, two bits are flipped in every free-list word of port 1, and
  // the next slot read flushes the port. The flush closes the packet and
  // discards nothing, and FLUSH must still be raised.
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

    // The competing stream, then the packet
    for (int n = 0; n < 20; n++) send(make_packet(STREAM, VC_ADAPTIVE_B, hop_to(TARGET), 32));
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
  // Dispatch
  // ---------------------------------------------------------------------------

  `HMK_TOP_TEST("top_upset_reset_sync", test_reset_upset())
  `HMK_TOP_TEST("top_upset_flush_close", test_flush_close())
