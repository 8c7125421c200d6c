// =============================================================================
// hmk_top_tb.sv
// Small-build router with endpoints, serializers and APB host
// =============================================================================

module hmk_top_tb;
  import hmk_pkg::*;
  import hmk_top_tb_pkg::*;
  import hmk_top_regs_pkg::*;

  localparam int unsigned LINKS = NUM_PORTS - 1;
  localparam int unsigned ROWS_USED = 64;
  localparam int unsigned BRING_UP_LIMIT = 4000;
  localparam int unsigned DRAIN_LIMIT = 40000;
  localparam int unsigned QUIET_CYCLES = 300;
  localparam int unsigned IDLE_LATENCY_LIMIT = 9;
  localparam int unsigned VC0_TAIL_LIMIT = 60;
  localparam int unsigned RESTART_CYCLES = 16;
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned CORE_RESET_MIN = 160;
  localparam int unsigned CORE_ENTRY_CYCLES = 4;
  localparam int unsigned CORE_EXIT_CYCLES = 3;
  localparam int unsigned NAK_TIMER_CYCLES = 128;

`include "hmk_top_reset_paths.svh"

  // ---------------------------------------------------------------------------
  // Clock, resets and the router
  // ---------------------------------------------------------------------------

  logic                             clk;
  logic                             rst_core_n;
  logic                             rst_apb_n;
  logic                             endpoint_rst_next_n;
  logic                             endpoint_rst_n = 1'b0;

  logic [NUM_PORTS-1:1]             link_rx_valid;
  logic [NUM_PORTS-1:1][LINK_W-1:0] link_rx_word;
  logic [NUM_PORTS-1:1]             link_tx_valid;
  logic [NUM_PORTS-1:1][LINK_W-1:0] link_tx_word;
  logic                             irq;

  hmk_top_apb_if apb (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // The endpoint links are reset from the next value a cycle ahead, as the
  // router takes its core reset leaves
  always @(posedge clk) endpoint_rst_n <= endpoint_rst_next_n;

  hmk_router dut (
      .clk          (clk),
      .rst_core_n   (rst_core_n),
      .rst_apb_n    (rst_apb_n),
      .link_rx_valid(link_rx_valid),
      .link_rx_word (link_rx_word),
      .link_tx_valid(link_tx_valid),
      .link_tx_word (link_tx_word),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Serializers and endpoints, one pair per link
  // ---------------------------------------------------------------------------

  for (genvar p = 1; p < NUM_PORTS; p++) begin : gen_link
    logic       endpoint_tx_valid;
    link_word_t endpoint_tx_word;
    logic       endpoint_rx_valid;
    link_word_t endpoint_rx_word;
    logic       router_rx_valid;
    link_word_t router_rx_word;
    logic       up;

    hmk_top_serializer #(
        .PORT     (p),
        .DIRECTION(0)
    ) to_router (
        .clk      (clk),
        .in_valid (endpoint_tx_valid),
        .in_word  (endpoint_tx_word),
        .out_valid(router_rx_valid),
        .out_word (router_rx_word)
    );

    hmk_top_serializer #(
        .PORT     (p),
        .DIRECTION(1)
    ) to_endpoint (
        .clk      (clk),
        .in_valid (link_tx_valid[p]),
        .in_word  (link_tx_word[p]),
        .out_valid(endpoint_rx_valid),
        .out_word (endpoint_rx_word)
    );

    hmk_top_endpoint #(
        .PORT(p)
    ) endpoint (
        .clk       (clk),
        .rst_n     (endpoint_rst_n),
        .rst_next_n(endpoint_rst_next_n),
        .rx_valid  (endpoint_rx_valid),
        .rx_word   (endpoint_rx_word),
        .tx_valid  (endpoint_tx_valid),
        .tx_word   (endpoint_tx_word),
        .link_up   (up)
    );

    assign link_rx_valid[p] = router_rx_valid;
    assign link_rx_word[p]  = router_rx_word;
  end

  // ---------------------------------------------------------------------------
  // Pin monitor
  // ---------------------------------------------------------------------------

  // First INIT sent by each router port since the mark was cleared
  longint unsigned first_init_cycle[NUM_PORTS];

  // Port that must not start a packet while it is masked. A packet that had
  // reached the router before the mask may have been committed to the port
  // and is sent whole once its link is up.
  int              masked_port;
  int              masked_last;
  longint unsigned masked_from;

  always @(posedge clk) begin
    link_word_t word;
    ctrl_msg_t  message;
    if (masked_port != masked_last) masked_from = cycle;
    masked_last = masked_port;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (link_rx_valid[p]) begin
        word = link_rx_word[p];
        if ((word.kind == KIND_HEAD || word.kind == KIND_SINGLE) && scoreboard.packets.exists(
                word.payload[31:0]
            ) && scoreboard.packets[word.payload[31:0]].rx_pin_cycle == NO_CYCLE)
          scoreboard.packets[word.payload[31:0]].rx_pin_cycle = cycle;
      end
      if (link_tx_valid[p]) begin
        word = link_tx_word[p];
        if (p == masked_port && (word.kind == KIND_HEAD || word.kind == KIND_SINGLE) &&
            !(scoreboard.packets.exists(word.payload[31:0]) &&
              scoreboard.packets[word.payload[31:0]].rx_pin_cycle < masked_from))
          fail($sformatf("head %016h sent on masked port %0d", word.payload, p));
        if ((word.kind == KIND_HEAD || word.kind == KIND_SINGLE) && scoreboard.packets.exists(
                word.payload[31:0]
            ) && scoreboard.packets[word.payload[31:0]].tx_head_cycle == NO_CYCLE)
          scoreboard.packets[word.payload[31:0]].tx_head_cycle = cycle;
        if (word.kind == KIND_SINGLE && scoreboard.packets.exists(
                word.payload[31:0]
            ) && scoreboard.packets[word.payload[31:0]].tx_tail_cycle == NO_CYCLE)
          scoreboard.packets[word.payload[31:0]].tx_tail_cycle = cycle;
        if (word.kind == KIND_TAIL && scoreboard.packets.exists(
                word.payload[63:32]
            ) && scoreboard.packets[word.payload[63:32]].tx_tail_cycle == NO_CYCLE)
          scoreboard.packets[word.payload[63:32]].tx_tail_cycle = cycle;
        message = word.payload;
        if (word.kind == KIND_CONTROL && first_init_cycle[p] == NO_CYCLE &&
            (message.ctype == CTRL_INIT || message.ctype == CTRL_INIT_ACK))
          first_init_cycle[p] = cycle;
      end
    end
  end

  // Last control word of a checked type at each receive pin, and the last
  // fall of each live bit. The live bit is the mask that the route units
  // apply to every adaptive set.
  longint unsigned      rx_control_cycle[NUM_PORTS];
  longint unsigned      live_fall_cycle [NUM_PORTS];
  logic [NUM_PORTS-1:0] live_last;

  initial begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_control_cycle[p] = NO_CYCLE;
      live_fall_cycle[p]  = NO_CYCLE;
    end
    live_last = '0;
  end

  always @(posedge clk) begin
    link_word_t word;
    ctrl_msg_t  message;
    for (int p = 1; p < NUM_PORTS; p++) begin
      word    = link_rx_word[p];
      message = word.payload;
      if (link_rx_valid[p] && word.kind == KIND_CONTROL
          && message.ctype inside {CTRL_ACK, CTRL_NAK, CTRL_REPLAY, CTRL_INIT, CTRL_INIT_ACK})
        rx_control_cycle[p] = cycle;
      if (live_last[p] && !dut.cfg_bus.port_live[p]) live_fall_cycle[p] = cycle;
    end
    live_last = dut.cfg_bus.port_live;
  end

  // ---------------------------------------------------------------------------
  // Checks every cycle
  // ---------------------------------------------------------------------------

  // Internal reset windows, from the pins through the synchronizer: entry
  // three cycles after the pin falls and exit two cycles after it rises, one
  // cycle later each for the core reset. PREADY may still show its
  // registered value in the first cycle of a reset.
  logic [4:0] core_sync;
  logic [3:0] apb_sync;

  always @(posedge clk) begin
    core_sync <= {core_sync[3:0], rst_core_n};
    apb_sync  <= {apb_sync[2:0], rst_apb_n};
    if (cycle > 5 && ((!core_sync[2] && !core_sync[3] && !core_sync[4])
        || (!apb_sync[1] && !apb_sync[2] && !apb_sync[3])) && apb.pready !== 1'b0)
      fail("PREADY not low during a reset");
    for (int p = 1; p < NUM_PORTS; p++)
    if (rst_core_n && core_sync[1] && link_tx_valid[p] === 1'bx)
      fail($sformatf("link_tx_valid[%0d] unknown out of reset", p));
    if (core_sync[1] && apb_sync[1] && apb.psel && apb.penable && apb.pready === 1'bx)
      fail("PREADY unknown in an access phase");
  end

  // ---------------------------------------------------------------------------
  // Credit monitors, one per link
  // ---------------------------------------------------------------------------

  // The router's terms come from its unit interfaces, because no register
  // gives its per-VC credit counts: link to buffer (rx_flit), buffer to link
  // (return_credit), link to output queue (rx_credit, mirror), output queue
  // to link (txq) and the buffer's held counts (port_ctrl). Its own count is
  // rebuilt from them.
  logic router_in_reset;

  assign router_in_reset = !rst_core_n || core_sync != '1;

  for (genvar p = 1; p < NUM_PORTS; p++) begin : gen_credit
    link_word_t tx_word   [2];
    link_word_t rx_word   [2];
    int         count     [2][NUM_VCS];

    assign tx_word[0] = link_tx_word[p];
    assign tx_word[1] = gen_link[p].endpoint_tx_word;
    assign rx_word[0] = link_rx_word[p];
    assign rx_word[1] = gen_link[p].endpoint_rx_word;

    always_comb begin
      for (int v = 0; v < NUM_VCS; v++) begin
        count[0][v] = 0;
        count[1][v] = gen_link[p].endpoint.count[v];
      end
    end

    hmk_credit_monitor #(
        .SIDE0($sformatf("router port %0d", p)),
        .SIDE1($sformatf("endpoint %0d", p))
    ) monitor (
        .clk               (clk),
        .cycle             (cycle),
        .enable            (1'b1),
        .in_reset          ({!endpoint_rst_n, router_in_reset}),
        .restart           ({gen_link[p].endpoint.ctrl.restart, dut.port_ctrl[p].restart}),
        .tapped            (2'b11),
        .counted           (2'b10),
        .link_up           ({gen_link[p].endpoint.ctrl.link_up, dut.port_ctrl[p].link_up}),
        .tx_valid          ({gen_link[p].endpoint_tx_valid, link_tx_valid[p]}),
        .tx_word           (tx_word),
        .rx_valid          ({gen_link[p].endpoint_rx_valid, link_rx_valid[p]}),
        .rx_word           (rx_word),
        .flit_sent         ({gen_link[p].endpoint.tx_flit.valid && gen_link[p].endpoint.tx_flit.ready,
                             dut.txq[p].valid && dut.txq[p].ready}),
        .flit_sent_vc      ({gen_link[p].endpoint.tx_flit.vc, dut.txq[p].vc}),
        .flit_received     ({gen_link[p].endpoint.rx_flit.valid, dut.rx_flit[p].valid}),
        .flit_received_vc  ({gen_link[p].endpoint.rx_flit.vc, dut.rx_flit[p].vc}),
        .credit_received   ({gen_link[p].endpoint.rx_credit.valid, dut.rx_credit[p].valid}),
        .credit_received_vc({gen_link[p].endpoint.rx_credit.vc, dut.rx_credit[p].vc}),
        .credit_returned   ({gen_link[p].endpoint.return_credit.valid, dut.return_credit[p].valid}),
        .credit_returned_vc({gen_link[p].endpoint.return_credit.vc, dut.return_credit[p].vc}),
        .mirror_load       ({gen_link[p].endpoint.mirror.load, dut.mirror[p].load}),
        .mirror_count      ({gen_link[p].endpoint.mirror.count, dut.mirror[p].count}),
        .buffered          ({gen_link[p].endpoint.ctrl.held, dut.port_ctrl[p].held}),
        .count             (count)
    );
  end

  // ---------------------------------------------------------------------------
  // Test sequencing helpers
  // ---------------------------------------------------------------------------

  string           test_name;
  int unsigned     seed;
  bit              traffic_on;
  int unsigned     generators_done;
  int unsigned     lost_total;
  longint unsigned recovered_cycle;
  int unsigned     watchdog_cycles;

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic finish_test();
    note($sformatf("%s ends after %0d cycles", test_name, cycle));
    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, first_error, error_count);
      $fatal(1, "failed");
    end
  endtask

  task automatic wait_links_up(input string label);
    int unsigned waited;
    bit          all_up;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      all_up = 1;
      for (int p = 1; p < NUM_PORTS; p++) if (!endpoint_up[p]) all_up = 0;
    end while (!all_up && waited < BRING_UP_LIMIT);
    if (!all_up) begin
      string down;
      down = "";
      for (int p = 1; p < NUM_PORTS; p++) if (!endpoint_up[p]) down = {down, $sformatf(" %0d", p)};
      fail($sformatf("%s: links not up after %0d cycles:%s", label, BRING_UP_LIMIT, down));
    end else begin
      note($sformatf("%s: every link up after %0d cycles", label, waited));
    end
  endtask

  // Router port live as read over APB
  task automatic wait_port_live(input int unsigned port, input string label);
    logic [31:0] status;
    int unsigned tries;
    tries = 0;
    do begin
      apb.read(port_reg(port, PORT_STATUS), status);
      tries++;
    end while (!status[PORT_STATUS_LIVE] && tries < 400);
    if (!status[PORT_STATUS_LIVE])
      fail($sformatf("%s: port %0d not live, status %08h", label, port, status));
  endtask

  // ---------------------------------------------------------------------------
  // Configuration and route tables over APB
  // ---------------------------------------------------------------------------

  task automatic table_command(input logic [31:0] command, input string label);
    logic [31:0] status;
    int unsigned tries;
    apb.write(TABLE_CMD, command);
    tries = 0;
    do begin
      apb.read(TABLE_STATUS, status);
      tries++;
    end while ((status[TABLE_STATUS_BUSY] || !status[TABLE_STATUS_DONE]) && tries < 200);
    if (!status[TABLE_STATUS_DONE] || status[TABLE_STATUS_BUSY])
      fail($sformatf("%s: table command %0d never finished, status %08h", label, command, status));
    if (status[TABLE_STATUS_REJECTED])
      fail($sformatf("%s: table command %0d rejected, status %08h", label, command, status));
  endtask

  task automatic write_row(input int unsigned row, input int unsigned epoch,
                           input route_entry_t entry);
    apb.write(TABLE_ROW, (32'(epoch) << TABLE_ROW_EPOCH_BIT) | 32'(row));
    apb.write(TABLE_ENTRY,
              (32'(entry.valid) << TABLE_ENTRY_VALID_BIT) |
                           (32'(entry.escape_port) << TABLE_ENTRY_ESCAPE_LSB) |
                           32'(entry.vc0_port));
    apb.write(TABLE_MINIMAL, 32'(entry.minimal));
    apb.write(TABLE_NONMINIMAL, 32'(entry.nonminimal));
    table_command(TABLE_CMD_WRITE, $sformatf("row %0d epoch %0d", row, epoch));
    model.half[epoch][row] = entry;
    model.programmed[epoch][row] = 1;
  endtask

  task automatic check_row(input int unsigned row, input int unsigned epoch);
    logic [31:0] value;
    route_entry_t entry;
    entry = model.half[epoch][row];
    apb.write(TABLE_ROW, (32'(epoch) << TABLE_ROW_EPOCH_BIT) | 32'(row));
    table_command(TABLE_CMD_READ, $sformatf("read row %0d", row));
    apb.read_expect(TABLE_ENTRY,
                    (32'(entry.valid) << TABLE_ENTRY_VALID_BIT) |
                                 (32'(entry.escape_port) << TABLE_ENTRY_ESCAPE_LSB) |
                                 32'(entry.vc0_port),
                    $sformatf("row %0d epoch %0d", row, epoch));
    apb.read_expect(TABLE_MINIMAL, 32'(entry.minimal), $sformatf("row %0d minimal", row));
    apb.read_expect(TABLE_NONMINIMAL, 32'(entry.nonminimal), $sformatf("row %0d nonminimal", row));
  endtask

  function automatic route_entry_t random_entry(input int unsigned row);
    route_entry_t entry;
    entry = '0;
    entry.valid = (row % 16) != 15;
    entry.vc0_port = PORT_W'(1 + $urandom % LINKS);
    entry.escape_port = PORT_W'(1 + $urandom % LINKS);
    entry.minimal[entry.escape_port] = 1'b1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (($urandom % 100) < 25) entry.minimal[p] = 1'b1;
      else if (($urandom % 100) < 30) entry.nonminimal[p] = 1'b1;
    end
    return entry;
  endfunction

  task automatic program_tables();
    for (int row = 0; row < ROWS_USED; row++)
      for (int epoch = 0; epoch < 2; epoch++) write_row(row, epoch, random_entry(row));
    check_row(3, 0);
    check_row(ROWS_USED - 2, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  localparam logic [15:0] LOSS_COUNTERS[13] = '{
      LINK_REPLAY_TRUNCATED,
      LINK_REPLAY_UNRESOLVED,
      IN_HEAD_DISCARD,
      IN_BODY_ERROR,
      IN_FLUSH,
      IN_CREDIT_VIOLATION,
      IN_PROTOCOL_ERROR,
      IN_LINK_CLOSE,
      IN_TRUNCATION,
      DROP_UNCORRECTABLE,
      OUT_XBAR_ERROR,
      OUT_ERROR_END,
      LINK_PROTOCOL_ERROR
  };

  task automatic check_counters(input string label, input bit expect_clean);
    int unsigned drop_range[NUM_PORTS];
    int unsigned drop_invalid[NUM_PORTS];
    int unsigned drop_no_port[NUM_PORTS];
    int unsigned in_packets[NUM_PORTS];
    logic [31:0] value;

    for (int p = 0; p < NUM_PORTS; p++) begin
      drop_range[p]   = 0;
      drop_invalid[p] = 0;
      drop_no_port[p] = 0;
      in_packets[p]   = 0;
    end
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      in_packets[packet.source]++;
      case (packet.fate)
        FATE_DROP_RANGE: drop_range[packet.source]++;
        FATE_DROP_INVALID: drop_invalid[packet.source]++;
        FATE_DROP_NO_PORT: drop_no_port[packet.source]++;
        default: ;
      endcase
    end

    for (int p = 1; p < NUM_PORTS; p++) begin
      apb.read_expect(port_reg(p, DROP_RANGE), drop_range[p], $sformatf(
                      "%s DROP_RANGE[%0d]", label, p));
      apb.read_expect(port_reg(p, DROP_INVALID), drop_invalid[p], $sformatf(
                      "%s DROP_INVALID[%0d]", label, p));
      apb.read_expect(port_reg(p, DROP_NO_PORT), drop_no_port[p], $sformatf(
                      "%s DROP_NO_PORT[%0d]", label, p));
      apb.read_expect(port_reg(p, IN_PACKETS), in_packets[p], $sformatf(
                      "%s IN_PACKETS[%0d]", label, p));
      apb.read_expect(port_reg(p, OUT_PACKETS), scoreboard.packets_out[p], $sformatf(
                      "%s OUT_PACKETS[%0d]", label, p));
      if (expect_clean) begin
        foreach (LOSS_COUNTERS[k])
        apb.read_expect(port_reg(p, LOSS_COUNTERS[k]), 0, $sformatf(
                        "%s port %0d counter %02h", label, p, LOSS_COUNTERS[k]));
      end
    end
  endtask

  // Sum of every counter that records a lost or cut packet
  task automatic read_loss_counters(output int unsigned total);
    logic  [31:0] value;
    string        line;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      line = "";
      for (int k = 0; k <= $size(LOSS_COUNTERS); k++) begin
        logic [15:0] offset;
        offset = (k == $size(LOSS_COUNTERS)) ? DROP_NO_PORT : LOSS_COUNTERS[k];
        apb.read(port_reg(p, offset), value);
        total += value;
        if (value != 0) line = {line, $sformatf(" %02h=%0d", offset, value)};
      end
      if (line != "") note($sformatf("port %0d loss counters:%s", p, line));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drain and end-of-test checks
  // ---------------------------------------------------------------------------

  task automatic drain(input string label);
    int unsigned waited;
    bit          busy;

    traffic_on = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_hold_percent[p][v] = 0;
        credit_freeze[p][v] = 0;
      end

    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = scoreboard.outstanding() != 0 || cycle - scoreboard.last_flit_cycle < QUIET_CYCLES;
      for (int p = 1; p < NUM_PORTS; p++) if (!endpoint_idle[p]) busy = 1;
    end while (busy && waited < DRAIN_LIMIT);
    if (busy)
      fail($sformatf(
           "%s: traffic did not drain in %0d cycles, %0d packets outstanding",
           label,
           DRAIN_LIMIT,
           scoreboard.outstanding()
           ));
    else note($sformatf("%s: drained after %0d cycles", label, waited));

    // Credits ride on null words, so they are back well within the quiet time
    wait_cycles(100);
    for (int p = 1; p < NUM_PORTS; p++)
      for (int v = 0; v < NUM_VCS; v++) begin
        if (endpoint_count[p][v] != 0)
          fail($sformatf(
               "%s: endpoint %0d vc %0d credit count %0d at rest, expected 0",
               label,
               p,
               v,
               endpoint_count[p][v]
               ));
        if (endpoint_buffered[p][v] != 0)
          fail($sformatf(
               "%s: endpoint %0d vc %0d holds %0d flits at rest",
               label,
               p,
               v,
               endpoint_buffered[p][v]
               ));
        if (scoreboard.open[p][v])
          fail($sformatf("%s: packet left open at port %0d vc %0d", label, p, v));
      end
  endtask

  // The router may fill exactly the reserved and shared space of a stalled VC,
  // which holds only if its credit mirror of that link is back at zero
  task automatic credit_probe(input int unsigned source, input int unsigned target,
                              input string label);
    localparam int unsigned PACKETS = 60;
    int unsigned hops [PATH_HOPS];
    int unsigned held;
    for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
    hops[0] = target;
    credit_freeze[target][VC_CONTROL] = 1;
    for (int n = 0; n < PACKETS; n++)
      send(make_packet(source, VC_CONTROL, path_header(1, hops), 8));
    wait_cycles(800);
    held = endpoint_buffered[target][VC_CONTROL];
    $display("SUMMARY %s: router filled %0d VC0 flits into stalled port %0d", label, held, target);
    if (held != VC_RESERVED + SHARED_POOL)
      fail($sformatf(
           "%s: router sent %0d VC0 flits into a stalled port %0d, expected %0d",
           label,
           held,
           target,
           VC_RESERVED + SHARED_POOL
           ));
    credit_freeze[target][VC_CONTROL] = 0;
    drain({label, " probe"});
  endtask

  function automatic void check_delivery(input string label, output int unsigned lost);
    int unsigned shown;
    int unsigned delivered;
    int unsigned risky;
    shown = 0;
    lost = 0;
    delivered = 0;
    risky = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.at_risk) risky++;
      if (packet.delivered == 1) delivered++;
      // A head that entered after the recovery is no longer at risk
      if (packet.at_risk && packet.rx_pin_cycle != NO_CYCLE && packet.rx_pin_cycle >= recovered_cycle)
        packet.at_risk = 0;
      if (packet.fate == FATE_DELIVER && packet.delivered == 0) begin
        if (packet.at_risk) begin
          lost++;
          if (lost <= 12)
            note($sformatf(
                 "%s: lost %s, queued %0d, on rx pins %0d, head out %0d, routes %p",
                 label,
                 packet.describe(),
                 packet.queued_cycle,
                 longint'(packet.rx_pin_cycle),
                 longint'(packet.tx_head_cycle),
                 packet.legal_port
                 ));
        end else begin
          if (shown < 10) fail($sformatf("%s: %s never delivered", label, packet.describe()));
          else error_count++;
          shown++;
        end
      end else if (packet.truncated) begin
        lost++;
        if (lost <= 12)
          note($sformatf(
               "%s: cut %s at port %0d, on rx pins %0d",
               label,
               packet.describe(),
               packet.out_port,
               longint'(packet.rx_pin_cycle)
               ));
      end
    end
    foreach (scoreboard.responses[tag])
    if (scoreboard.responses[tag].delivered == 0) begin
      if (scoreboard.responses[tag].at_risk) lost++;
      else fail($sformatf("%s: response %0d never delivered", label, tag));
    end
    $display(
        "SUMMARY %s: %0d packets sent, %0d delivered, %0d cut, %0d lost or cut while at risk (%0d at risk), %0d flits received",
        label, scoreboard.sent.size(), delivered, scoreboard.truncated_count, lost, risky,
        scoreboard.flits_received);
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  typedef enum int {
    MIX_TABLE,
    MIX_PATH,
    MIX_BOTH
  } mix_e;

  function automatic int unsigned random_length();
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < 25) return 1;
    if (roll < 60) return 2 + $urandom % 7;
    return 9 + $urandom % 24;
  endfunction

  function automatic int unsigned random_vc();
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < 25) return VC_CONTROL;
    if (roll < 45) return VC_ESCAPE;
    return (roll < 72) ? VC_ADAPTIVE_A : VC_ADAPTIVE_B;
  endfunction

  function automatic hmk_top_packet random_table_packet(input int unsigned source,
                                                        input bit errors);
    logic [11:0] dest;
    int unsigned roll;
    roll = $urandom % 100;
    if (errors && roll < 4 && TABLE_ROWS < 4096)
      dest = 12'(TABLE_ROWS + $urandom % (4096 - TABLE_ROWS));
    else dest = 12'($urandom % ROWS_USED);
    if (!errors && !model.half[0][dest].valid) dest = dest - 1;
    return make_packet(
        source,
        random_vc(),
        logical_header(
            1'($urandom), ($urandom % 100) < 10, dest, 16'($urandom)
        ),
        random_length()
    );
  endfunction

  function automatic hmk_top_packet random_path_packet(input int unsigned source, input bit errors);
    int unsigned hops  [PATH_HOPS];
    int unsigned count;
    int unsigned roll;
    for (int h = 0; h < PATH_HOPS; h++) hops[h] = $urandom % 32;
    hops[0] = 1 + $urandom % LINKS;
    count = 1 + $urandom % PATH_HOPS;
    roll = $urandom % 100;
    if (errors && roll < 3 && NUM_PORTS < 32) hops[0] = NUM_PORTS + $urandom % (32 - NUM_PORTS);
    else if (errors && roll < 5) count = 6 + $urandom % 2;
    return make_packet(source, random_vc(), path_header(count, hops), random_length());
  endfunction

  // Offered load: keep about target_flits queued at each endpoint
  task automatic run_traffic(input int unsigned source, input int unsigned packets, input mix_e mix,
                             input bit errors, input int unsigned target_flits,
                             input int unsigned gap_limit);
    hmk_top_packet packet;
    for (int n = 0; n < packets && traffic_on; n++) begin
      while (queued_flits(source) > target_flits) @(posedge clk);
      if (gap_limit != 0) wait_cycles($urandom % gap_limit);
      if (mix == MIX_TABLE || (mix == MIX_BOTH && ($urandom % 2) == 0))
        packet = random_table_packet(source, errors);
      else packet = random_path_packet(source, errors);
      send(packet);
    end
    generators_done++;
  endtask

  task automatic run_backpressure(input int unsigned cycles, input int unsigned max_percent);
    int unsigned port;
    int unsigned vc;
    for (int p = 1; p < NUM_PORTS; p++)
      for (int v = 0; v < NUM_VCS; v++) credit_hold_percent[p][v] = $urandom % (max_percent + 1);
    for (int elapsed = 0; elapsed < cycles && traffic_on; elapsed += 400) begin
      port = 1 + $urandom % LINKS;
      vc = $urandom % NUM_VCS;
      credit_freeze[port][vc] = 1;
      wait_cycles(100 + $urandom % 200);
      credit_freeze[port][vc] = 0;
      wait_cycles(100);
    end
  endtask

  task automatic random_traffic(input mix_e mix, input int unsigned packets, input bit errors,
                                input int unsigned backpressure_percent);
    traffic_on = 1;
    generators_done = 0;
    fork
      run_backpressure(1000000, backpressure_percent);
    join_none
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        run_traffic(source, packets, mix, errors, 64, 12);
      join_none
    end
    wait_traffic();
  endtask

  task automatic wait_traffic();
    while (generators_done < LINKS) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Management requests
  // ---------------------------------------------------------------------------

  int unsigned next_tag;

  task automatic inband_request(input int unsigned source, input int unsigned vc,
                                input logic [31:0] route_header, input logic [3:0] opcode,
                                input logic [15:0] offset, input logic [31:0] wdata,
                                input int unsigned reply_port, input logic [31:0] expected_data,
                                input logic [1:0] expected_status);
    hmk_top_packet          packet;
    hmk_top_response        response;
    int unsigned            hops     [PATH_HOPS];
    logic            [31:0] reply;
    logic            [ 7:0] tag;

    tag = 8'(next_tag);
    next_tag++;
    for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
    hops[0] = reply_port;
    reply = path_header(1, hops);

    packet = make_packet(source, vc, route_header, 2);
    packet.vc0_ordered = 0;
    packet.data[0] = {route_header, opcode, tag, 4'b0, offset};
    packet.data[1] = {reply, wdata};

    response = new();
    response.tag = tag;
    response.port = reply_port;
    response.vc = vc;
    response.head = {strip_hop(reply), opcode, tag, expected_status, 2'b0, offset};
    response.tail = {32'b0, expected_data};
    response.delivered = 0;
    response.at_risk = 0;
    scoreboard.expect_response(response);
    send(packet);
    if (packet.fate != FATE_MGMT)
      fail($sformatf("bench: request %0d not routed to management", tag));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_table();
    apb.write(EDGE_PORT, 32'h0000_000E);
    apb.write(ACTIVE_EPOCH, 32'h1);
    model.edge_port = 8'h0E;
    model.active_epoch = 1'b1;
    program_tables();
    random_traffic(MIX_TABLE, 150, 1, 50);
    drain("table");
    credit_probe(1, 2, "table");
    check_delivery("table", lost_total);
    if (lost_total != 0) fail($sformatf("table: %0d packets lost", lost_total));
    check_counters("table", 1);
  endtask

  task automatic test_path();
    int unsigned hops[PATH_HOPS];
    int unsigned discards;
    int unsigned requests;
    logic [31:0] zero_path;

    for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
    zero_path = path_header(0, hops);
    apb.write(NONMINIMAL_BIAS, 32'd5);

    fork
      random_traffic(MIX_PATH, 120, 1, 50);
      begin
        requests = 0;
        discards = 0;
        for (int n = 0; n < 40; n++) begin
          int unsigned source;
          int unsigned vc;
          wait_cycles(40 + $urandom % 60);
          source = 1 + $urandom % LINKS;
          vc = $urandom % NUM_VCS;
          case (n % 5)
            0:
            inband_request(source, vc, zero_path, MSG_OP_READ, ID, 0, 1 + $urandom % LINKS,
                           ID_VALUE, MSG_STATUS_DONE);
            1:
            inband_request(source, vc, zero_path, MSG_OP_READ, BUILD, 0, 1 + $urandom % LINKS,
                           BUILD_SMALL, MSG_STATUS_DONE);
            2:
            inband_request(source, vc, zero_path, MSG_OP_READ, NONMINIMAL_BIAS, 0,
                           1 + $urandom % LINKS, 32'd5, MSG_STATUS_DONE);
            3: begin
              // Port 0 named as the hop delivers to management as well
              hops[0] = 0;
              inband_request(source, vc, path_header(1 + $urandom % PATH_HOPS, hops), MSG_OP_READ,
                             ID, 0, 1 + $urandom % LINKS, ID_VALUE, MSG_STATUS_DONE);
            end
            default:
            inband_request(source, vc, zero_path, MSG_OP_READ, 16'h0002, 0, 1 + $urandom % LINKS,
                           32'h0, MSG_STATUS_SLVERR);
          endcase
          requests++;
          if (n % 8 == 7) begin
            // Single-flit packet to management is consumed without a response
            hmk_top_packet packet;
            packet = make_packet(source, vc, zero_path, 1);
            packet.vc0_ordered = 0;
            send(packet);
            discards++;
          end
        end
      end
    join

    // One write in band, read back over APB
    inband_request(2, VC_ESCAPE, zero_path, MSG_OP_WRITE, SCRUB_INTERVAL, 32'd777, 5, 32'h0,
                   MSG_STATUS_DONE);
    requests++;
    drain("path");
    check_delivery("path", lost_total);
    if (lost_total != 0) fail($sformatf("path: %0d packets lost", lost_total));
    apb.read_expect(SCRUB_INTERVAL, 32'd777, "in-band write");
    apb.read_expect(INBAND_REQUESTS, requests, "INBAND_REQUESTS");
    apb.read_expect(INBAND_DISCARDS, discards, "INBAND_DISCARDS");
    check_counters("path", 1);
  endtask

  // Every port sends to itself, path-addressed, on every VC
  task automatic test_loopback();
    int unsigned hops[PATH_HOPS];
    traffic_on = 1;
    fork
      run_backpressure(1000000, 40);
    join_none
    for (int n = 0; n < 60; n++) begin
      for (int p = 1; p < NUM_PORTS; p++) begin
        for (int h = 0; h < PATH_HOPS; h++) hops[h] = $urandom % 32;
        hops[0] = p;
        send(make_packet(
             p, random_vc(), path_header(1 + $urandom % PATH_HOPS, hops), random_length()));
      end
      wait_cycles(20);
    end
    drain("loopback");
    check_delivery("loopback", lost_total);
    if (lost_total != 0) fail($sformatf("loopback: %0d packets lost", lost_total));
    check_counters("loopback", 1);
  endtask

  task automatic test_latency();
    int unsigned worst;
    int unsigned samples;
    hmk_top_packet packet;
    route_entry_t entry;
    int unsigned hops[PATH_HOPS];

    // One row per output port, VC0 straight to it
    for (int p = 1; p < NUM_PORTS; p++) begin
      entry = '0;
      entry.valid = 1'b1;
      entry.vc0_port = PORT_W'(p);
      entry.escape_port = PORT_W'(p);
      entry.minimal[p] = 1'b1;
      write_row(p, 0, entry);
    end
    wait_cycles(200);

    worst   = 0;
    samples = 0;
    for (int source = 1; source < NUM_PORTS; source++) begin
      for (int k = 0; k < 3; k++) begin
        int unsigned target;
        target = 1 + (source + k) % LINKS;
        if (k == 2) begin
          for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
          hops[0] = target;
          packet  = make_packet(source, VC_CONTROL, path_header(1, hops), 1);
        end else begin
          packet = make_packet(source, VC_CONTROL, logical_header(0, 0, 12'(target), 16'h0),
                               k == 0 ? 1 : 8);
        end
        send(packet);
        wait_cycles(150);
        if (packet.rx_pin_cycle == NO_CYCLE || packet.tx_head_cycle == NO_CYCLE) begin
          fail($sformatf("latency: %s not seen on the pins", packet.describe()));
        end else begin
          int unsigned latency;
          latency = int'(packet.tx_head_cycle - packet.rx_pin_cycle);
          samples++;
          if (latency > worst) worst = latency;
          if (latency > IDLE_LATENCY_LIMIT)
            fail($sformatf(
                 "latency: %s head took %0d cycles, limit %0d",
                 packet.describe(),
                 latency,
                 IDLE_LATENCY_LIMIT
                 ));
        end
      end
    end
    $display("FIGURE small_vc0_idle_latency_cycles %0d", worst);
    $display("SUMMARY latency: %0d idle VC0 heads, worst %0d cycles pin to pin", samples, worst);
    drain("latency");
    check_delivery("latency", lost_total);
    if (lost_total != 0) fail($sformatf("latency: %0d packets lost", lost_total));
  endtask

  // Bulk source that keeps every bulk VC busy
  task automatic run_bulk(input int unsigned source);
    hmk_top_packet packet;
    while (traffic_on) begin
      for (int v = VC_ESCAPE; v < NUM_VCS; v++) begin
        if (queued_packets(source, v) < 2) begin
          packet = make_packet(
              source,
              v,
              logical_header(
                  0, 0, 12'(1 + $urandom % LINKS), 16'($urandom)
              ),
              8 + $urandom % 25
          );
          send(packet);
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic run_control(input int unsigned source, input int unsigned cycles);
    hmk_top_packet packet;
    for (int elapsed = 0; elapsed < cycles;) begin
      int unsigned gap;
      gap = 40 + $urandom % 81;
      wait_cycles(gap);
      elapsed += gap;
      packet = make_packet(source, VC_CONTROL,
                           logical_header(0, 0, 12'(1 + $urandom % LINKS), 16'($urandom)), 8);
      send(packet);
    end
  endtask

  function automatic void tail_figures(input string prefix, input int unsigned latencies[$]);
    int unsigned sorted   [$];
    int unsigned histogram[8];
    longint      sum;
    int unsigned bin;
    sorted = latencies;
    sorted.sort();
    if (sorted.size() == 0) begin
      fail($sformatf("%s: no samples", prefix));
      return;
    end
    sum = 0;
    foreach (sorted[i]) sum += sorted[i];
    for (int b = 0; b < 8; b++) histogram[b] = 0;
    foreach (sorted[i]) begin
      bin = sorted[i] / 10;
      if (bin > 7) bin = 7;
      histogram[bin]++;
    end
    $display("FIGURE %s_samples %0d", prefix, sorted.size());
    $display("FIGURE %s_min_cycles %0d", prefix, sorted[0]);
    $display("FIGURE %s_mean_cycles %0.1f", prefix, real'(sum) / sorted.size());
    $display("FIGURE %s_p99_cycles %0d", prefix, sorted[(sorted.size()*99)/100]);
    $display("FIGURE %s_max_cycles %0d", prefix, sorted[$]);
    for (int b = 0; b < 8; b++)
    $display(
        "FIGURE %s_histogram_%0d_%s %0d",
        prefix,
        b * 10,
        b == 7 ? "up" : $sformatf(
            "%0d", b * 10 + 9
        ),
        histogram[b]
    );
  endfunction

  task automatic tail_latencies(input int unsigned vc, input int unsigned length,
                                input int unsigned first_id, output int unsigned latencies[$]);
    latencies.delete();
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (packet.vc != vc || packet.length() != length || packet.delivered != 1) continue;
      if ((packet.id & ~ID_FLAG) < first_id) continue;
      if (packet.rx_pin_cycle == NO_CYCLE || packet.tx_tail_cycle == NO_CYCLE) begin
        fail($sformatf("%s delivered but not seen on the pins", packet.describe()));
        continue;
      end
      latencies.push_back(int'(packet.tx_tail_cycle - packet.rx_pin_cycle));
    end
  endtask

  task automatic simple_tables();
    route_entry_t entry;
    for (int p = 1; p < NUM_PORTS; p++) begin
      entry = '0;
      entry.valid = 1'b1;
      entry.vc0_port = PORT_W'(p);
      entry.escape_port = PORT_W'(p);
      entry.minimal[p] = 1'b1;
      entry.nonminimal[1+p%LINKS] = 1'b1;
      write_row(p, 0, entry);
      write_row(p, 1, entry);
    end
  endtask

  task automatic vc0_under_bulk(input string label, input int unsigned run_cycles,
                                input string figure_prefix, input int unsigned tail_limit);
    int unsigned latencies[$];
    int unsigned worst;

    simple_tables();
    traffic_on = 1;
    for (int p = 1; p < NUM_PORTS; p++)
      for (int v = VC_ESCAPE; v < NUM_VCS; v++) credit_hold_percent[p][v] = 20;
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        run_bulk(source);
        run_control(source, run_cycles);
      join_none
    end
    wait_cycles(run_cycles);
    drain(label);
    check_delivery(label, lost_total);
    if (lost_total != 0) fail($sformatf("%s: %0d packets lost", label, lost_total));

    tail_latencies(VC_CONTROL, 8, 0, latencies);
    tail_figures(figure_prefix, latencies);
    worst = 0;
    foreach (latencies[i]) if (latencies[i] > worst) worst = latencies[i];
    if (worst > tail_limit)
      fail($sformatf("%s: VC0 tail took %0d cycles, limit %0d", label, worst, tail_limit));
  endtask

  task automatic test_vc0_load();
    vc0_under_bulk("vc0_load", 20000, "small_vc0_tail_under_bulk", VC0_TAIL_LIMIT);
    check_counters("vc0_load", 1);
  endtask

  // Bit error rate of 1e-6 on both directions of every link
  task automatic test_bit_errors();
    int unsigned flips;
    int unsigned crc_errors;
    int unsigned replays;
    logic [31:0] value;

    for (int p = 1; p < NUM_PORTS; p++)
      for (int d = 0; d < 2; d++) serdes_flip_per_billion[d][p] = 1000;
    vc0_under_bulk("bit_errors", 12000, "small_vc0_tail_ber_1e6",
                   VC0_TAIL_LIMIT + NAK_TIMER_CYCLES);
    flips = 0;
    crc_errors = 0;
    replays = 0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      flips += serdes_flips[0][p];
      apb.read(port_reg(p, LINK_CRC_ERROR), value);
      crc_errors += value;
      apb.read(port_reg(p, LINK_REPLAY), value);
      replays += value;
    end
    $display(
        "SUMMARY bit_errors: %0d words corrupted toward the router, %0d counted as CRC errors, %0d replays started",
        flips, crc_errors, replays);
    if (crc_errors > flips)
      fail($sformatf("bit_errors: %0d CRC errors counted for %0d corrupted words", crc_errors, flips
           ));
    if (flips != 0 && crc_errors == 0) fail("bit_errors: corrupted words not counted");
  endtask

  task automatic test_hotspot();
    localparam int unsigned TARGET = 4;
    localparam int unsigned PER_SOURCE = 40;
    int unsigned latencies[$];
    int unsigned worst;
    longint unsigned first_head;
    longint unsigned last_tail;
    int unsigned flits;
    int unsigned first_id;
    route_entry_t entry;

    entry = '0;
    entry.valid = 1'b1;
    entry.vc0_port = PORT_W'(TARGET);
    entry.escape_port = PORT_W'(TARGET);
    entry.minimal[TARGET] = 1'b1;
    write_row(100, 0, entry);
    wait_cycles(100);

    for (int p = 1; p < NUM_PORTS; p++)
      for (int n = 0; n < PER_SOURCE; n++)
        send(make_packet(p, VC_CONTROL, logical_header(0, 0, 12'd100, 16'(n)), 1 + $urandom % 16));
    drain("hotspot");
    check_delivery("hotspot", lost_total);
    if (lost_total != 0) fail($sformatf("hotspot: %0d packets lost", lost_total));

    latencies.delete();
    worst = 0;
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
        fail($sformatf("hotspot: %s left on port %0d", packet.describe(), packet.out_port));
    end
    tail_figures("small_hotspot_burst_vc0_tail", latencies);
    if (last_tail > first_head)
      $display(
          "FIGURE small_hotspot_output_utilization %0.3f",
          real'(flits) / real'(last_tail - first_head)
      );

    // Same output at 85% load, 8-flit packets, for a latency bound
    first_id = next_id;
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        for (int n = 0; n < 120; n++) begin
          wait_cycles(40 + $urandom % 53);
          send(make_packet(source, VC_CONTROL, logical_header(0, 0, 12'd100, 16'(n)), 8));
        end
      join_none
    end
    wait fork;
    drain("hotspot rate");
    check_delivery("hotspot", lost_total);
    if (lost_total != 0) fail($sformatf("hotspot: %0d packets lost", lost_total));
    tail_latencies(VC_CONTROL, 8, first_id, latencies);
    tail_figures("small_hotspot_85pct_vc0_tail", latencies);
    check_counters("hotspot", 1);
  endtask

  // Background traffic for the reset tests
  task automatic start_background();
    traffic_on = 1;
    for (int p = 1; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned source = p;
        run_traffic(source, 100000, MIX_BOTH, 0, 48, 20);
      join_none
    end
  endtask

  hmk_top_packet stray;

  // A data word that a link in training or restart must ignore
  function automatic link_word_t stray_word(input logic [7:0] context_value);
    link_word_t  word;
    int unsigned hops [PATH_HOPS];
    for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
    hops[0] = 2;
    word = '0;
    word.kind = KIND_SINGLE;
    word.vc = VC_CONTROL;
    word.payload = {path_header(1, hops), stray.id};
    return seal(word, context_value);
  endfunction

  task automatic make_stray();
    stray = new();
    stray.id = ID_FLAG | 32'h7FFF_FF00;
    stray.source = 1;
    stray.vc = VC_CONTROL;
    stray.data.push_back('0);
    stray.fate = FATE_DROP_NO_PORT;
    scoreboard.add_packet(stray);
  endtask

  function automatic void inject(input int unsigned port, input longint unsigned at_cycle,
                                 input link_word_t word);
    serdes_inject_cycle[0][port].push_back(at_cycle);
    serdes_inject_word[0][port].push_back(word);
  endfunction

  task automatic test_core_reset();
    longint unsigned        rise;
    int unsigned            stretch;
    int unsigned            low_samples;
    int unsigned            first_low;
    int unsigned            pin_rise;
    int unsigned            unit_first_low;
    int unsigned            unit_first_high;
    int unsigned            unit_low;
    logic            [31:0] value;
    bit                     slverr;

    program_tables();
    apb.write(NONMINIMAL_BIAS, 32'd3);
    make_stray();
    start_background();
    wait_cycles(1500);

    // Core reset in mid-traffic. The pin pulse is shorter than the minimum
    // core reset, so the reset ends that much later than CORE_EXIT_CYCLES
    // after the pin rises.
    risk_port = -1;
    scoreboard.mark_at_risk(-1);
    stretch = (CORE_RESET_MIN > RESET_CYCLES - 1) ? CORE_RESET_MIN - (RESET_CYCLES - 1) : 0;
    @(posedge clk);
    rst_core_n <= 1'b0;
    for (int k = 1; k <= RESET_CYCLES + stretch + CORE_EXIT_CYCLES + 1; k++)
      inject(1, cycle + k, stray_word(8'(k)));
    wait_cycles(RESET_CYCLES);
    rst_core_n <= 1'b1;
    rise = cycle + 1 + stretch;
    model.reset_config();

    // First cycle after the reset ends: an APB read and a data word on port 1
    inject(1, rise + CORE_EXIT_CYCLES, stray_word(8'h00));
    inject(2, rise + CORE_EXIT_CYCLES, stray_word(8'h00));

    // The router stays silent and PREADY low for the whole minimum length
    wait_cycles(4);
    while (cycle + 1 < rise) begin
      @(posedge clk);
      if (apb.pready !== 1'b0 || link_tx_valid !== '0)
        fail($sformatf("core reset: PREADY %b, link_tx_valid %b %0d cycles before the reset ends",
                       apb.pready, link_tx_valid, rise + CORE_EXIT_CYCLES - cycle));
    end
    while (cycle + 2 < rise + CORE_EXIT_CYCLES) @(posedge clk);
    apb.access(1'b0, NONMINIMAL_BIAS, '0, value, slverr);
    if (apb.last_setup_cycle != rise + CORE_EXIT_CYCLES)
      fail($sformatf("bench: APB setup in cycle %0d, expected %0d", apb.last_setup_cycle,
                     rise + CORE_EXIT_CYCLES));
    if (slverr || value !== NONMINIMAL_BIAS_RESET || apb.last_waits != APB_WAIT_STATES)
      fail($sformatf(
           "core reset: first access read %08h slverr %0d after %0d wait states, expected %08h after %0d",
           value,
           slverr,
           apb.last_waits,
           NONMINIMAL_BIAS_RESET,
           APB_WAIT_STATES
           ));
    apb.read_expect(ID, ID_VALUE, "core reset ID");

    wait_links_up("core reset");
    recovered_cycle = cycle;
    risk_port = -2;
    wait_cycles(1500);
    drain("core_reset");
    credit_probe(4, 1, "core_reset");
    check_delivery("core_reset", lost_total);
    $display("SUMMARY core_reset: endpoint replay truncations %0d, endpoint packets cut %0d", sum(
             endpoint_replay_truncated), sum(endpoint_tx_cut));

    // Second core reset with the bus idle and a pin pulse longer than the
    // minimum. The reset seen by the units is sampled after every edge and
    // compared with the pin samples.
    apb.write(NONMINIMAL_BIAS, 32'd3);
    low_samples = CORE_RESET_MIN + 20;
    first_low = 0;
    pin_rise = 0;
    unit_first_low = 0;
    unit_first_high = 0;
    unit_low = 0;
    @(posedge clk);
    rst_core_n <= 1'b0;
    for (int edge_number = 1; edge_number <= low_samples + 10; edge_number++) begin
      @(posedge clk);
      if (!rst_core_n && first_low == 0) first_low = edge_number;
      if (rst_core_n && first_low != 0 && pin_rise == 0) pin_rise = edge_number;
      rst_core_n <= (edge_number >= low_samples);
      #1;
      if (`HMK_CORE_LEAF_OUT !== '1) begin
        unit_low++;
        if (unit_first_low == 0) unit_first_low = edge_number;
      end else if (unit_first_low != 0 && unit_first_high == 0) begin
        unit_first_high = edge_number;
      end
    end
    model.reset_config();
    $display("FIGURE core_reset_entry_cycles %0d", unit_first_low + 1 - first_low);
    $display("FIGURE core_reset_exit_cycles %0d", unit_first_high + 1 - pin_rise);
    if (unit_first_low + 1 != first_low + CORE_ENTRY_CYCLES)
      fail($sformatf("core reset: took effect %0d cycles after the pin fell, expected %0d",
                     unit_first_low + 1 - first_low, CORE_ENTRY_CYCLES));
    if (unit_first_high + 1 != pin_rise + CORE_EXIT_CYCLES)
      fail($sformatf("core reset: ended %0d cycles after the pin rose, expected %0d",
                     unit_first_high + 1 - pin_rise, CORE_EXIT_CYCLES));
    if (unit_low != low_samples - 1)
      fail($sformatf("core reset: %0d cycles long for a pin low at %0d edges, expected %0d",
                     unit_low, low_samples, low_samples - 1));
    apb.read_expect(NONMINIMAL_BIAS, NONMINIMAL_BIAS_RESET, "second core reset NONMINIMAL_BIAS");
    wait_links_up("second core reset");
  endtask

  function automatic int unsigned sum(input int unsigned values[NUM_PORTS]);
    int unsigned total;
    total = 0;
    foreach (values[i]) total += values[i];
    return total;
  endfunction

  task automatic test_apb_reset();
    longint unsigned        start;
    longint unsigned        rise;
    logic            [31:0] value;
    bit                     slverr;

    program_tables();
    apb.write(NONMINIMAL_BIAS, 32'd3);
    start_background();
    wait_cycles(1500);

    // Write accepted, then the APB reset pin falls in its first access cycle
    start = cycle;
    fork
      apb.start_and_drop(NONMINIMAL_BIAS, 32'd5);
    join_none
    while (cycle < start + 2) @(posedge clk);
    rst_apb_n <= 1'b0;
    wait_cycles(RESET_CYCLES);
    rst_apb_n <= 1'b1;
    rise = cycle + 1;

    // Setup phase in the first cycle after the reset ends
    while (cycle < rise) @(posedge clk);
    apb.access(1'b0, NONMINIMAL_BIAS, '0, value, slverr);
    if (apb.last_setup_cycle != rise + 2)
      fail($sformatf("bench: APB setup in cycle %0d, expected %0d", apb.last_setup_cycle, rise + 2
           ));
    if (slverr || value !== 32'd5 || apb.last_waits != APB_WAIT_STATES)
      fail($sformatf(
           "APB reset: first access read %08h slverr %0d after %0d wait states, expected 00000005 after %0d",
           value,
           slverr,
           apb.last_waits,
           APB_WAIT_STATES
           ));

    wait_cycles(1500);
    drain("apb_reset");
    check_delivery("apb_reset", lost_total);
    if (lost_total != 0) fail($sformatf("apb_reset: %0d packets lost", lost_total));
    check_counters("apb_reset", 1);
  endtask

  task automatic test_port_restart();
    localparam int unsigned PORT = 3;
    logic            [31:0] status;
    longint unsigned        restart_seen;
    longint unsigned        restart_cleared;
    longint unsigned        window_end;
    int unsigned            polls;
    int unsigned            losses;
    int unsigned            lost_inbound;
    int unsigned            lost_outbound;
    longint unsigned        restart_cycle;
    bit                     was_restarting;

    program_tables();
    make_stray();
    start_background();
    wait_cycles(1500);

    risk_port = PORT;
    scoreboard.mark_at_risk(PORT);
    first_init_cycle[PORT] = NO_CYCLE;

    // Stray data words on the port from the restart until it trains again
    fork
      begin
        int unsigned k;
        k = 0;
        window_end = NO_CYCLE;
        while (cycle < window_end && k < 3000) begin
          inject(PORT, cycle + 2, stray_word(8'(k)));
          k++;
          if (first_init_cycle[PORT] != NO_CYCLE && window_end == NO_CYCLE)
            window_end = first_init_cycle[PORT] + 3;
          @(posedge clk);
        end
      end
    join_none

    wait_cycles(4);
    apb.checking_waits = 1;
    apb.write(port_reg(PORT, PORT_CTRL), PORT_CTRL_RESTART);
    restart_cycle = cycle;

    // Back-to-back status reads across the end of the restart
    restart_seen = NO_CYCLE;
    restart_cleared = NO_CYCLE;
    was_restarting = 0;
    polls = 0;
    do begin
      apb.read(port_reg(PORT, PORT_STATUS), status);
      polls++;
      if (status[PORT_STATUS_RESTARTING]) begin
        if (restart_cleared != NO_CYCLE) fail("port restart: restart flag set again");
        if (restart_seen == NO_CYCLE) restart_seen = apb.last_setup_cycle;
        if (status[PORT_STATUS_LIVE] || status[PORT_STATUS_LINK_UP])
          fail($sformatf("port restart: status %08h live or up during restart", status));
        was_restarting = 1;
      end else if (was_restarting && restart_cleared == NO_CYCLE) begin
        restart_cleared = apb.last_setup_cycle;
      end
    end while (!status[PORT_STATUS_LIVE] && polls < 200);
    apb.checking_waits = 0;
    if (restart_seen == NO_CYCLE) fail("port restart: restart flag never seen");
    else if (restart_cleared == NO_CYCLE) fail("port restart: restart never ended");
    else if (restart_cleared - restart_seen > RESTART_CYCLES + 2 * (APB_WAIT_STATES + 2))
      fail($sformatf(
           "port restart: restart flag seen for %0d cycles, hold is %0d",
           restart_cleared - restart_seen,
           RESTART_CYCLES
           ));
    if (!status[PORT_STATUS_LIVE]) fail($sformatf("port restart: port %0d not live again", PORT));
    if (first_init_cycle[PORT] == NO_CYCLE) fail("port restart: no INIT sent after the restart");

    wait_links_up("port restart");
    recovered_cycle = cycle;
    risk_port = -2;
    wait_cycles(1500);
    drain("port_restart");
    credit_probe(1, PORT, "port_restart");
    check_delivery("port_restart", lost_total);
    read_loss_counters(losses);
    lost_inbound  = 0;
    lost_outbound = 0;
    foreach (scoreboard.sent[i]) begin
      hmk_top_packet packet;
      packet = scoreboard.sent[i];
      if (!packet.at_risk || packet.fate != FATE_DELIVER || packet.delivered != 0) continue;
      if (packet.source == PORT && packet.rx_pin_cycle < restart_cycle) lost_inbound++;
      else if (packet.source != PORT && packet.rx_pin_cycle < restart_cycle) lost_outbound++;
    end
    $display(
        "SUMMARY port_restart: restart written in cycle %0d, lost %0d packets that were inside port %0d before it, %0d from other ports routed to it",
        restart_cycle, lost_inbound, PORT, lost_outbound);
    $display(
        "SUMMARY port_restart: %0d at-risk packets lost or cut, %0d counted by the router, %0d by the endpoint link, %0d closed at the endpoint",
        lost_total, losses, endpoint_replay_truncated[PORT], endpoint_rx_close[PORT]);
    if (lost_total > losses + endpoint_replay_truncated[PORT] + endpoint_tx_cut[PORT] +
        endpoint_rx_close[PORT])
      fail($sformatf(
           "port restart: %0d packets lost but only %0d counted",
           lost_total,
           losses + endpoint_replay_truncated[PORT] + endpoint_tx_cut[PORT] +
               endpoint_rx_close[PORT]
           ));
  endtask

  // Both directions of one link cut under traffic, then restored
  task automatic test_link_death();
    localparam int unsigned PORT = 5;
    localparam int unsigned PARTNER = 6;
    localparam int unsigned DEATH_CYCLES = 4 * int'(DEFAULT_HEARTBEAT_PERIOD);
    localparam int unsigned MASK_CYCLES = 16;
    localparam int unsigned RESOLVE_CYCLES = 260;
    logic            [31:0] status;
    logic            [31:0] value;
    longint unsigned        cut;
    longint unsigned        masked;
    longint unsigned        restored;
    int unsigned            losses;
    int unsigned            counted;

    program_tables();
    apb.write(link_group(PARTNER), PORT);
    model.link_group[PARTNER] = PORT;
    model.flap_port = PORT;
    start_background();
    wait_cycles(1500);

    risk_port = PORT;
    scoreboard.mark_at_risk(PORT);
    cut = cycle;
    serdes_cut[0][PORT] = 1;
    serdes_cut[1][PORT] = 1;

    // Dead after four missed heartbeats, masked within 16 more cycles
    masked = NO_CYCLE;
    do begin
      apb.read(port_reg(PORT, PORT_STATUS), status);
      if (status[PORT_STATUS_MASKED] && masked == NO_CYCLE) masked = apb.last_setup_cycle;
    end while (masked == NO_CYCLE && cycle < cut + 4 * DEATH_CYCLES);
    if (masked == NO_CYCLE) begin
      fail($sformatf(
           "link death: port %0d not masked %0d cycles after the cut", PORT, 4 * DEATH_CYCLES));
    end else begin
      $display("FIGURE small_link_death_cut_to_mask_cycles %0d", masked - cut);
      if (masked - cut < DEATH_CYCLES - DEFAULT_HEARTBEAT_PERIOD ||
          masked - cut > DEATH_CYCLES + MASK_CYCLES + 2 * (APB_WAIT_STATES + 2))
        fail($sformatf(
             "link death: masked %0d cycles after the cut, expected %0d to %0d",
             masked - cut,
             DEATH_CYCLES - DEFAULT_HEARTBEAT_PERIOD,
             DEATH_CYCLES + MASK_CYCLES
             ));
      if (!status[PORT_STATUS_DEAD] || status[PORT_STATUS_LIVE])
        fail($sformatf("link death: status %08h after the mask", status));

      // Live bit against the last control word at the receive pin
      if (live_fall_cycle[PORT] == NO_CYCLE || live_fall_cycle[PORT] < cut
          || rx_control_cycle[PORT] == NO_CYCLE)
        fail("link death: no fall of the live bit after the cut");
      else begin
        $display("FIGURE small_link_death_control_to_mask_cycles %0d",
                 live_fall_cycle[PORT] - rx_control_cycle[PORT]);
        if (live_fall_cycle[PORT] - rx_control_cycle[PORT] <= DEATH_CYCLES ||
            live_fall_cycle[PORT] - rx_control_cycle[PORT] > DEATH_CYCLES + MASK_CYCLES)
          fail($sformatf(
               "link death: live bit fell %0d cycles after the last control word, expected %0d to %0d",
               live_fall_cycle[PORT] - rx_control_cycle[PORT],
               DEATH_CYCLES + 1,
               DEATH_CYCLES + MASK_CYCLES
               ));
      end
    end
    model.link_up[PORT] = 0;

    // Packets that won the port before the mask may still be replayed or cut
    wait_cycles(MASK_CYCLES);
    masked_port = PORT;

    // Packets committed to the dead port are cut after the packet timeout
    wait_cycles(2600);
    serdes_cut[0][PORT] = 0;
    serdes_cut[1][PORT] = 0;
    wait_links_up("link restore");

    // The dead side walks its replay buffer twice before it goes up, at most
    // RESOLVE_CYCLES after the later of the death and the peer INIT
    restored = cycle;
    do begin
      apb.read(port_reg(PORT, PORT_STATUS), status);
    end while (!status[PORT_STATUS_LINK_UP] && cycle - restored < RESOLVE_CYCLES + 50);
    $display("FIGURE small_link_death_restore_to_up_cycles %0d", cycle - restored);
    if (!status[PORT_STATUS_LINK_UP] || !status[PORT_STATUS_MASKED] || status[PORT_STATUS_LIVE])
      fail($sformatf(
           "link death: status %08h after the link came back, expected up and masked", status));
    masked_port = -1;
    apb.write(port_reg(PORT, PORT_CTRL), PORT_CTRL_REENABLE);
    wait_port_live(PORT, "link death re-enable");
    model.link_up[PORT] = 1;
    recovered_cycle = cycle;
    risk_port = -2;

    wait_cycles(1500);
    model.flap_port = -1;
    drain("link_death");
    credit_probe(1, PORT, "link_death");
    check_delivery("link_death", lost_total);
    apb.read_expect(port_reg(PORT, LINK_DEATH), 1, "LINK_DEATH");
    apb.read(IRQ_STATUS, value);
    if (value[1:0] != 2'b11)
      fail($sformatf("link death: IRQ_STATUS %08h, expected LINK_DEATH and PORT_MASKED set", value
           ));
    read_loss_counters(losses);
    counted = losses + endpoint_replay_truncated[PORT] + endpoint_tx_cut[PORT] +
        endpoint_rx_close[PORT];
    $display("SUMMARY link_death: %0d at-risk packets lost or cut, %0d counted", lost_total,
             counted);
    if (lost_total > counted)
      fail($sformatf("link death: %0d packets lost but only %0d counted", lost_total, counted));
  endtask

  // ---------------------------------------------------------------------------
  // Test processes
  // ---------------------------------------------------------------------------

  // Each test has an initial process of its own, because every task that a
  // process calls is inlined into one coroutine, and one coroutine holding all
  // tests took gcc most of the build. The test reseeds its process
  // from +seed, so its stimulus does not depend on the other tests compiled in.
  bit bench_up;
  bit test_found;

  `define HMK_TOP_TEST(NAME, CALL) \
    initial begin \
      wait (bench_up); \
      if (test_name == NAME) begin \
        process::self().srandom(seed); \
        test_found = 1'b1; \
        CALL; \
        finish_test(); \
      end \
    end

  `HMK_TOP_TEST("top_loopback", test_loopback())
  `HMK_TOP_TEST("top_table", test_table())
  `HMK_TOP_TEST("top_path", test_path())
  `HMK_TOP_TEST("top_latency", test_latency())
  `HMK_TOP_TEST("top_vc0_load", test_vc0_load())
  `HMK_TOP_TEST("top_hotspot", test_hotspot())
  `HMK_TOP_TEST("top_bit_errors", test_bit_errors())
  `HMK_TOP_TEST("top_core_reset", test_core_reset())
  `HMK_TOP_TEST("top_apb_reset", test_apb_reset())
  `HMK_TOP_TEST("top_port_restart", test_port_restart())
  `HMK_TOP_TEST("top_link_death", test_link_death())

`ifndef HMK_LARGE
`include "hmk_top_fault_tests.svh"
`include "hmk_top_group_tests.svh"
`include "hmk_top_guard_tests.svh"
`include "hmk_top_leaf_tests.svh"
`include "hmk_top_counter_tests.svh"
`include "hmk_top_route_tests.svh"
`include "hmk_top_period_tests.svh"
`endif
`include "hmk_top_large_tests.svh"

  `undef HMK_TOP_TEST

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_table";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400000;
    // In the first step of an initial block, $urandom draws from the stream of
    // the process started before it, so this process is reseeded as well as
    // the thread stream of the endpoint and serializer models.
    void'($urandom(seed));
    process::self().srandom(seed);
    reset_bench();
    for (int p = 1; p < NUM_PORTS; p++)
    for (int d = 0; d < 2; d++) serdes_latency[d][p] = 2 + $urandom % 5;
    cycle = 0;
    error_count = 0;
    next_tag = 0;
    traffic_on = 0;
    recovered_cycle = NO_CYCLE;
    masked_port = -1;
    masked_last = -1;
    masked_from = 0;
    core_sync = '0;
    apb_sync = '0;
    for (int p = 0; p < NUM_PORTS; p++) first_init_cycle[p] = NO_CYCLE;

    rst_core_n = 1'b0;
    rst_apb_n = 1'b0;
    endpoint_rst_next_n = 1'b0;
    wait_cycles(CORE_RESET_MIN + 9);
    endpoint_rst_next_n <= 1'b1;
    wait_cycles(1);
    rst_core_n <= 1'b1;
    rst_apb_n <= 1'b1;
    wait_cycles(4);

    apb.read_expect(ID, ID_VALUE, "ID");
    apb.read_expect(BUILD, NUM_PORTS == 32 ? BUILD_LARGE : BUILD_SMALL, "BUILD");
    wait_links_up("bring-up");

    bench_up = 1'b1;
    wait_cycles(1);
    if (!test_found) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

  initial begin
    wait_cycles(10);
    wait_cycles(watchdog_cycles);
    fail($sformatf("watchdog: %0d cycles", watchdog_cycles));
    finish_test();
  end

endmodule
