// =============================================================================
// hmk_fabric_tb.sv
// Four small-build routers joined link to link
// =============================================================================

module hmk_fabric_tb;
  import hmk_pkg::*;
  import hmk_top_tb_pkg::*;
  import hmk_top_regs_pkg::*;
  import hmk_fabric_tb_pkg::*;

  // The core reset length counter has no reset of its own, so at power-up the
  // pin must stay low for at least 160 cycles
  localparam int unsigned RESET_CYCLES = 200;
  localparam int unsigned QUIET_CYCLES = 400;
  localparam int unsigned TARGET_RATIO_PERCENT = 150;
  localparam int unsigned HELD_TIMEOUT = 512;
  localparam int unsigned PROGRESS_CYCLES = 5000;

  // Wait bound of the table update, W = H * Q * (PACKET_TIMEOUT + 62), with
  // H = 3 routers on a route and Q flits of one VC ahead in each
  localparam int unsigned ROUTE_ROUTERS = 3;
  localparam int unsigned QUEUE_FLITS = VC_RESERVED + SHARED_POOL;
  localparam int unsigned FORWARD_SLACK = 62;

  // ---------------------------------------------------------------------------
  // Clock, resets and routers
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_core_n;
  logic endpoint_rst_next_n;
  logic endpoint_rst_n = 1'b0;

  // The endpoint link is reset from the next value a cycle ahead, as the
  // router takes its core reset leaves
  always @(posedge clk) endpoint_rst_n <= endpoint_rst_next_n;

  string       test_name;
  int unsigned seed;
  int unsigned watchdog_cycles;
  int unsigned window_cycles;
  int unsigned wait_bound;
  logic [31:0] epoch_preset;
  logic [31:0] upset_id;
  bit          upset_planned;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  logic       router_tx_valid  [BENCH_SLOTS];
  link_word_t router_tx_word   [BENCH_SLOTS];
  logic       router_rx_valid  [BENCH_SLOTS];
  link_word_t router_rx_word   [BENCH_SLOTS];
  logic       from_router_valid[BENCH_SLOTS];
  link_word_t from_router_word [BENCH_SLOTS];
  logic       to_router_valid  [BENCH_SLOTS];
  link_word_t to_router_word   [BENCH_SLOTS];
  logic       endpoint_tx_valid[BENCH_SLOTS];
  link_word_t endpoint_tx_word [BENCH_SLOTS];
  logic       endpoint_rx_valid[BENCH_SLOTS];
  link_word_t endpoint_rx_word [BENCH_SLOTS];

  for (genvar r = 0; r < ROUTERS; r++) begin : gen_router
    logic [NUM_PORTS-1:1]             rx_valid;
    logic [NUM_PORTS-1:1][LINK_W-1:0] rx_word;
    logic [NUM_PORTS-1:1]             tx_valid;
    logic [NUM_PORTS-1:1][LINK_W-1:0] tx_word;
    logic                             irq;

    hmk_top_apb_if apb (.clk(clk));

    hmk_router router (
        .clk          (clk),
        .rst_core_n   (rst_core_n),
        .rst_apb_n    (rst_core_n),
        .link_rx_valid(rx_valid),
        .link_rx_word (rx_word),
        .link_tx_valid(tx_valid),
        .link_tx_word (tx_word),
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

    // -------------------------------------------------------------------------
    // Serializers and endpoints
    // -------------------------------------------------------------------------

    for (genvar p = 1; p < NUM_PORTS; p++) begin : gen_port
      localparam int unsigned SLOT = r * NUM_PORTS + p;
      logic up;

      assign rx_valid[p] = router_rx_valid[SLOT];
      assign rx_word[p] = router_rx_word[SLOT];
      assign router_tx_valid[SLOT] = tx_valid[p];
      assign router_tx_word[SLOT] = tx_word[p];

      hmk_top_serializer #(
          .PORT     (SLOT),
          .DIRECTION(1)
      ) from_router (
          .clk      (clk),
          .in_valid (tx_valid[p]),
          .in_word  (tx_word[p]),
          .out_valid(from_router_valid[SLOT]),
          .out_word (from_router_word[SLOT])
      );

      // Only ports that some topology gives an endpoint carry one
      if (p <= ENDPOINT_PORTS) begin : gen_endpoint
        hmk_top_serializer #(
            .PORT     (SLOT),
            .DIRECTION(0)
        ) to_router (
            .clk      (clk),
            .in_valid (endpoint_tx_valid[SLOT]),
            .in_word  (endpoint_tx_word[SLOT]),
            .out_valid(to_router_valid[SLOT]),
            .out_word (to_router_word[SLOT])
        );

        hmk_top_endpoint #(
            .PORT(p),
            .SLOT(SLOT)
        ) endpoint (
            .clk       (clk),
            .rst_n     (endpoint_rst_n),
            .rst_next_n(endpoint_rst_next_n),
            .rx_valid  (endpoint_rx_valid[SLOT]),
            .rx_word   (endpoint_rx_word[SLOT]),
            .tx_valid  (endpoint_tx_valid[SLOT]),
            .tx_word   (endpoint_tx_word[SLOT]),
            .link_up   (up)
        );
      end else begin : gen_link_only
        assign to_router_valid[SLOT] = 1'b0;
        assign to_router_word[SLOT] = '0;
        assign endpoint_tx_valid[SLOT] = 1'b0;
        assign endpoint_tx_word[SLOT] = '0;
        assign up = 1'b0;
      end
    end
  end

  // Port 0 slots have no link
  for (genvar r = 0; r < ROUTERS; r++) begin : gen_no_link
    assign router_tx_valid[r*NUM_PORTS] = 1'b0;
    assign router_tx_word[r*NUM_PORTS] = '0;
    assign from_router_valid[r*NUM_PORTS] = 1'b0;
    assign from_router_word[r*NUM_PORTS] = '0;
    assign to_router_valid[r*NUM_PORTS] = 1'b0;
    assign to_router_word[r*NUM_PORTS] = '0;
    assign endpoint_tx_valid[r*NUM_PORTS] = 1'b0;
    assign endpoint_tx_word[r*NUM_PORTS] = '0;
  end

  // Router to router where the topology joins two ports, endpoint otherwise
  always_comb begin
    for (int s = 0; s < BENCH_SLOTS; s++) begin
      if (peer_slot[s] >= 0) begin
        router_rx_valid[s]   = from_router_valid[peer_slot[s]];
        router_rx_word[s]    = from_router_word[peer_slot[s]];
        endpoint_rx_valid[s] = 1'b0;
        endpoint_rx_word[s]  = '0;
      end else begin
        router_rx_valid[s]   = to_router_valid[s];
        router_rx_word[s]    = to_router_word[s];
        endpoint_rx_valid[s] = from_router_valid[s];
        endpoint_rx_word[s]  = from_router_word[s];
      end
    end
  end

  // Links that a test cuts, and what the pin monitor knows of their receivers
  bit              watched         [BENCH_SLOTS];
  int unsigned     rx_expected     [BENCH_SLOTS];
  int              tx_token        [BENCH_SLOTS];
  int              rx_token        [BENCH_SLOTS];
  bit              credit_blind    [BENCH_SLOTS];
  longint unsigned init_arrival    [BENCH_SLOTS];
  bit              retrain_allowed;

  // ---------------------------------------------------------------------------
  // Credit monitors, one per link
  // ---------------------------------------------------------------------------

  // The routers are built as separate blocks, so only their pins are seen.
  // A router side counts its flits and credits from its pins, and a link
  // between two routers is checked from the port with the lower slot. A link
  // that a test lets retrain is not checked, because the monitor cannot see
  // the count loads of a lost state and would keep the credits of the
  // discarded replay buffers.
  logic [3:0] core_sync;
  logic       router_in_reset;

  initial core_sync = '0;

  always @(posedge clk) core_sync <= {core_sync[2:0], rst_core_n};

  assign router_in_reset = !rst_core_n || core_sync != 4'b1111;

  for (genvar r = 0; r < ROUTERS; r++) begin : gen_credit_router
    for (genvar p = 1; p < NUM_PORTS; p++) begin : gen_credit
      localparam int unsigned SLOT = r * NUM_PORTS + p;
      logic                             enable;
      logic                             endpoint;
      logic       [1:0]                 tx_valid;
      logic       [1:0]                 rx_valid;
      link_word_t                       tx_word        [2];
      link_word_t                       rx_word        [2];
      int                               count          [2][NUM_VCS];
      logic       [1:0]                 flit_sent;
      logic       [1:0][VC_W-1:0]       flit_sent_vc;
      logic       [1:0]                 flit_received;
      logic       [1:0][VC_W-1:0]       flit_received_vc;
      logic       [1:0]                 credit_received;
      logic       [1:0][VC_W-1:0]       credit_received_vc;
      logic       [1:0]                 credit_returned;
      logic       [1:0][VC_W-1:0]       credit_returned_vc;
      logic       [1:0]                 mirror_load;
      logic       [1:0][NUM_VCS-1:0][HELD_W-1:0] mirror_count;
      logic       [1:0][NUM_VCS-1:0][HELD_W-1:0] buffered;
      logic       [1:0]                 link_up;
      logic       [1:0]                 restart;

      always_comb begin
        endpoint = peer_slot[SLOT] < 0 && p <= ENDPOINT_PORTS;
        enable = endpoint || (peer_slot[SLOT] > int'(SLOT) && !(watched[SLOT] && retrain_allowed));
        tx_valid[0] = router_tx_valid[SLOT];
        tx_word[0] = router_tx_word[SLOT];
        rx_valid[0] = router_rx_valid[SLOT];
        rx_word[0] = router_rx_word[SLOT];
        if (peer_slot[SLOT] >= 0) begin
          tx_valid[1] = router_tx_valid[peer_slot[SLOT]];
          tx_word[1] = router_tx_word[peer_slot[SLOT]];
          rx_valid[1] = router_rx_valid[peer_slot[SLOT]];
          rx_word[1] = router_rx_word[peer_slot[SLOT]];
        end else begin
          tx_valid[1] = endpoint_tx_valid[SLOT];
          tx_word[1] = endpoint_tx_word[SLOT];
          rx_valid[1] = endpoint_rx_valid[SLOT];
          rx_word[1] = endpoint_rx_word[SLOT];
        end
      end

      if (p <= ENDPOINT_PORTS) begin : gen_taps
        always_comb begin
          for (int v = 0; v < NUM_VCS; v++) begin
            count[0][v] = 0;
            count[1][v] = gen_router[r].gen_port[p].gen_endpoint.endpoint.count[v];
          end
          flit_sent = {gen_router[r].gen_port[p].gen_endpoint.endpoint.tx_flit.valid &&
                       gen_router[r].gen_port[p].gen_endpoint.endpoint.tx_flit.ready, 1'b0};
          flit_sent_vc = {gen_router[r].gen_port[p].gen_endpoint.endpoint.tx_flit.vc, 2'b0};
          flit_received = {gen_router[r].gen_port[p].gen_endpoint.endpoint.rx_flit.valid, 1'b0};
          flit_received_vc = {gen_router[r].gen_port[p].gen_endpoint.endpoint.rx_flit.vc, 2'b0};
          credit_received = {gen_router[r].gen_port[p].gen_endpoint.endpoint.rx_credit.valid, 1'b0};
          credit_received_vc = {gen_router[r].gen_port[p].gen_endpoint.endpoint.rx_credit.vc, 2'b0};
          credit_returned = {gen_router[r].gen_port[p].gen_endpoint.endpoint.return_credit.valid,
                             1'b0};
          credit_returned_vc = {gen_router[r].gen_port[p].gen_endpoint.endpoint.return_credit.vc,
                                2'b0};
          mirror_load = {gen_router[r].gen_port[p].gen_endpoint.endpoint.mirror.load, 1'b0};
          mirror_count[1] = gen_router[r].gen_port[p].gen_endpoint.endpoint.mirror.count;
          mirror_count[0] = '0;
          buffered[1] = gen_router[r].gen_port[p].gen_endpoint.endpoint.ctrl.held;
          buffered[0] = '0;
          link_up = {gen_router[r].gen_port[p].gen_endpoint.endpoint.ctrl.link_up, 1'b0};
          restart = {gen_router[r].gen_port[p].gen_endpoint.endpoint.ctrl.restart, 1'b0};
        end
      end else begin : gen_no_taps
        always_comb begin
          for (int v = 0; v < NUM_VCS; v++) begin
            count[0][v] = 0;
            count[1][v] = 0;
          end
          flit_sent = '0;
          flit_sent_vc = '0;
          flit_received = '0;
          flit_received_vc = '0;
          credit_received = '0;
          credit_received_vc = '0;
          credit_returned = '0;
          credit_returned_vc = '0;
          mirror_load = '0;
          mirror_count = '0;
          buffered = '0;
          link_up = '0;
          restart = '0;
        end
      end

      hmk_credit_monitor #(
          .SIDE0($sformatf("router %0d port %0d", r, p)),
          .SIDE1($sformatf("peer of router %0d port %0d", r, p))
      ) monitor (
          .clk               (clk),
          .cycle             (cycle),
          .enable            (enable),
          .in_reset          ({endpoint ? !endpoint_rst_n : router_in_reset, router_in_reset}),
          .restart           (restart),
          .tapped            ({endpoint, 1'b0}),
          .counted           ({endpoint, 1'b0}),
          .link_up           (link_up),
          .tx_valid          (tx_valid),
          .tx_word           (tx_word),
          .rx_valid          (rx_valid),
          .rx_word           (rx_word),
          .flit_sent         (flit_sent),
          .flit_sent_vc      (flit_sent_vc),
          .flit_received     (flit_received),
          .flit_received_vc  (flit_received_vc),
          .credit_received   (credit_received),
          .credit_received_vc(credit_received_vc),
          .credit_returned   (credit_returned),
          .credit_returned_vc(credit_returned_vc),
          .mirror_load       (mirror_load),
          .mirror_count      (mirror_count),
          .buffered          (buffered),
          .count             (count)
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Pin monitor: hops, credits and hints
  // ---------------------------------------------------------------------------

  hmk_fabric_scoreboard fabric;

  int                   outstanding    [BENCH_SLOTS] [NUM_VCS];
  longint unsigned      outstanding_sum[BENCH_SLOTS];
  longint unsigned      hint_sum       [BENCH_SLOTS];
  int unsigned          hint_words     [BENCH_SLOTS];
  longint unsigned      sample_cycles;
  bit                   sampling;
  bit                   links_settled;
  longint unsigned      last_pin_flit;
  longint unsigned      sent_cycles    [BENCH_SLOTS] [NUM_VCS] [$];

  function automatic bit over_rule(input int unsigned slot);
    int unsigned excess;
    excess = 0;
    for (int v = 0; v < NUM_VCS; v++)
    if (outstanding[slot][v] > VC_RESERVED) excess += outstanding[slot][v] - VC_RESERVED;
    return excess > SHARED_POOL;
  endfunction

  // ---------------------------------------------------------------------------
  // Words a receiver accepts on a watched link
  // ---------------------------------------------------------------------------

  // VC0 heads of table packets per transmit slot and test phase
  localparam int unsigned PHASES = 3;
  int unsigned     vc0_heads       [BENCH_SLOTS] [PHASES];
  longint unsigned first_vc0_head  [BENCH_SLOTS] [PHASES];
  int unsigned     phase;

  // A link that a test cuts carries replays and retrains, so its flits and
  // credits are taken where the peer accepts them: a data word that passes
  // the CRC-8 with the expected number of the receiver. Each number passes
  // once, so a replayed word is taken once.
  function automatic logic [7:0] crc8(input logic [7:0] context_value, input logic [71:0] body);
    logic [79:0] message;
    logic [7:0]  crc;
    message = {context_value, body};
    crc = '0;
    for (int i = 79; i >= 0; i--) crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ message[i]) ? CRC_POLY : 8'h00);
    return crc;
  endfunction

  function automatic void take_credit(input int unsigned slot, input int unsigned vc);
    if (credit_blind[slot]) return;
    outstanding[slot][vc]--;
    if (outstanding[slot][vc] < 0)
      fail($sformatf("slot %0d vc %0d: credit returned with no flit outstanding", slot, vc));
  endfunction

  function automatic void take_flit(input int unsigned slot, input link_word_t word);
    flit_t flit;
    sent_cycles[slot][word.vc].push_back(cycle);
    if (!credit_blind[slot]) begin
      outstanding[slot][word.vc]++;
      if (outstanding[slot][word.vc] > VC_RESERVED && over_rule(slot))
        fail($sformatf("router %0d port %0d sent vc %0d beyond the credit rule", router_of(slot),
                       port_of(slot), word.vc));
    end
    if (word.vc == VC_CONTROL && (word.kind == KIND_HEAD || word.kind == KIND_SINGLE) &&
        word.payload[31] && !word.payload[63]) begin
      vc0_heads[slot][phase]++;
      if (first_vc0_head[slot][phase] == NO_CYCLE) first_vc0_head[slot][phase] = cycle;
    end
    flit.data = word.payload;
    flit.kind = word.kind;
    fabric.hop(router_of(slot), port_of(slot), word.vc, flit);
  endfunction

  // An INIT or INIT_ACK with a new training token reaches the receiver after
  // every word the sender sent before its retrain, and the packets the
  // sender had open on the link are then gone at both ends
  function automatic void take_accepted(input int unsigned slot, input link_word_t word);
    int unsigned sender;
    init_msg_t   init;
    sender = peer_slot[slot];
    init = word.payload;
    if (word.kind == KIND_CONTROL && (init.ctype == CTRL_INIT || init.ctype == CTRL_INIT_ACK) &&
        rx_token[slot] != int'(word.vc)) begin
      rx_token[slot] = int'(word.vc);
      for (int v = 0; v < NUM_VCS; v++) fabric.link_open[sender][v] = 0;
    end
    if (word.kind > KIND_ERROR || word.crc != crc8(8'(rx_expected[slot]), word[LINK_BODY_W-1:0]))
      return;
    rx_expected[slot] = (rx_expected[slot] + 1) % (1 << SEQ_W);
    if (word.credit_valid) take_credit(slot, word.credit_vc);
    if (word.kind != KIND_NULL) take_flit(sender, word);
  endfunction

  function automatic void watch_training(input int unsigned slot, input link_word_t word);
    init_msg_t init;
    init = word.payload;
    if (init.ctype != CTRL_INIT && init.ctype != CTRL_INIT_ACK) return;
    if (tx_token[slot] == int'(word.vc)) return;
    tx_token[slot] = int'(word.vc);
    if (!links_settled) return;
    note($sformatf("router %0d port %0d trains with token %0d", router_of(slot), port_of(slot),
                   word.vc));
    if (!retrain_allowed)
      fail($sformatf("router %0d port %0d retrained", router_of(slot), port_of(slot)));

    // The bench sees neither count load, so the credit terms of the link stop
    credit_blind[slot] = 1;
    credit_blind[peer_slot[slot]] = 1;
  endfunction

  always @(posedge clk) begin
    link_word_t word;
    ctrl_msg_t  message;
    init_msg_t  init;
    if (rst_core_n && fabric != null) begin
      for (int s = 0; s < BENCH_SLOTS; s++) begin
        if (port_of(s) == 0) continue;

        // Credits back to the router on its receive pins, and the first
        // cycle of each head from an endpoint
        if (router_rx_valid[s]) begin
          word = router_rx_word[s];
          if (word.kind >= KIND_BODY && word.kind <= KIND_ERROR) last_pin_flit = cycle;
          if (watched[s]) begin
            take_accepted(s, word);
            init = word.payload;
            if (links_settled && word.kind == KIND_CONTROL && init.ctype == CTRL_INIT &&
                init_arrival[s] == NO_CYCLE)
              init_arrival[s] = cycle;
          end else if (word.kind <= KIND_ERROR && word.credit_valid) begin
            take_credit(s, word.credit_vc);
          end
          if (!is_link(s) && (word.kind == KIND_HEAD || word.kind == KIND_SINGLE) &&
              word.payload[31] && fabric.packets.exists(word.payload[31:0]) &&
              fabric.packets[word.payload[31:0]].rx_pin_cycle == NO_CYCLE)
            fabric.packets[word.payload[31:0]].rx_pin_cycle = cycle;
        end

        if (!router_tx_valid[s]) continue;
        word = router_tx_word[s];
        if (word.kind >= KIND_BODY && word.kind <= KIND_ERROR) begin
          last_pin_flit = cycle;
          if (!watched[s]) take_flit(s, word);
        end else if (word.kind == KIND_CONTROL) begin
          message = word.payload;
          if (watched[s]) watch_training(s, word);
          // INIT_ACK goes on until the peer's first data word, so it is allowed.
          // A watched link may retry, and retrain where the test allows it.
          else if (links_settled && (message.ctype == CTRL_NAK || message.ctype == CTRL_REPLAY ||
                                     message.ctype == CTRL_INIT))
            fail($sformatf(
                 "router %0d port %0d sent control type %0d on an error-free link",
                 router_of(
                     s
                 ),
                 port_of(
                     s
                 ),
                 message.ctype
                 ));
          if (sampling && message.ctype <= CTRL_REPLAY) begin
            hint_sum[s] += message.hint;
            hint_words[s]++;
          end
        end
      end
      if (sampling) begin
        sample_cycles++;
        for (int s = 0; s < BENCH_SLOTS; s++)
        for (int v = 0; v < NUM_VCS; v++) outstanding_sum[s] += outstanding[s][v];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flight computer
  // ---------------------------------------------------------------------------

  // The requests live in a class, because the simulator copies a module task
  // into every caller and the copies made the bench too slow to compile
  hmk_fabric_host host;

  task automatic write_tables(input int unsigned router, input bit nonminimal,
                              input bit both_epochs);
    foreach (endpoint_slots[i])
      for (int e = 0; e < 2; e++)
        if (both_epochs || e == fabric.router_model[router].active_epoch)
          host.write_row(router, endpoint_slots[i], e, fabric_entry(router, endpoint_slots[i], nonminimal
                    ));
  endtask

  // ---------------------------------------------------------------------------
  // Bring-up from reset, in band only
  // ---------------------------------------------------------------------------

  longint unsigned reset_end_cycle;
  longint unsigned bring_up_cycles;
  int unsigned     packet_timeout_cycles;

  task automatic configure_router(input int unsigned router, input bit nonminimal,
                                  input int unsigned packet_timeout);
    logic         [NUM_PORTS-1:0] edges;
    int unsigned                  ports [$];
    hmk_top_model                 model;

    model = fabric.router_model[router];

    // A path packet to a port that is not live is dropped, so the requests
    // to a remote router wait until the link toward it is live at router 0
    if (router != FC_ROUTER) begin
      ports_toward(FC_ROUTER, router, ports);
      host.wait_live(FC_ROUTER, ports[0]);
    end
    host.read_expect(router, ID, ID_VALUE, "ID");
    host.read_expect(router, BUILD, BUILD_SMALL, "BUILD");

    // Link groups of parallel links, then edge ports
    for (int n = 0; n < ROUTERS; n++) begin
      if (n == router) continue;
      ports_toward(router, n, ports);
      foreach (ports[i]) begin
        host.write(router, link_group(ports[i]), ports[0]);
        model.link_group[ports[i]] = ports[0];
      end
    end
    edges = endpoint_mask(router);
    host.write(router, EDGE_PORT, 32'(edges));
    model.edge_port = edges;
    if (packet_timeout != 0) host.write(router, PACKET_TIMEOUT, packet_timeout);
    write_selection(router);

    write_tables(router, nonminimal, 1);

    // Every link port up and live
    for (int p = 1; p < NUM_PORTS; p++) host.wait_live(router, p);
  endtask

  // Selection registers for sweeps by hand, left at reset unless given
  task automatic write_selection(input int unsigned router);
    int unsigned value;
    if ($value$plusargs("nonminimal_bias=%d", value)) host.write(router, NONMINIMAL_BIAS, value);
    if ($value$plusargs("cost_shift=%d", value)) host.write(router, COST_SHIFT, value);
    if ($value$plusargs("escape_wait=%d", value)) host.write(router, ESCAPE_WAIT, value);
  endtask

  task automatic bring_up(input bit nonminimal, input int unsigned packet_timeout);
    int unsigned     finished;
    longint unsigned router_cycles[ROUTERS];
    longint unsigned serial_bound;
    longint unsigned largest_bound;
    finished = 0;
    packet_timeout_cycles = packet_timeout != 0 ? packet_timeout : DEFAULT_PACKET_TIMEOUT;
    for (int r = 0; r < ROUTERS; r++) begin
      fork
        automatic int unsigned router = r;
        begin
          configure_router(router, nonminimal, packet_timeout);
          router_cycles[router] = cycle - reset_end_cycle;
          finished++;
        end
      join_none
    end
    while (finished < ROUTERS) @(posedge clk);
    bring_up_cycles = cycle - reset_end_cycle;
    $display("FIGURE %s_bring_up_cycles %0d", test_name, bring_up_cycles);
    note($sformatf("fabric up %0d cycles after reset, %0d requests sent", bring_up_cycles, host.next_tag
         ));

    // Requests times round trip, summed for one router after another and
    // largest for the routers in parallel, against the cycles measured
    serial_bound = 0;
    largest_bound = 0;
    for (int r = 0; r < ROUTERS; r++) begin
      longint unsigned product;
      product = longint'(host.requests[r]) * host.fastest[r];
      serial_bound += product;
      if (product > largest_bound) largest_bound = product;
      $display("SUMMARY %s: router %0d up after %0d cycles, %0d requests, round trip %0d, product %0d",
               test_name, r, router_cycles[r], host.requests[r], host.fastest[r], product);
    end
    $display("FIGURE %s_bring_up_serial_bound_cycles %0d", test_name, serial_bound);
    $display("FIGURE %s_bring_up_largest_router_bound_cycles %0d", test_name, largest_bound);
    $display("FIGURE %s_bring_up_response_spacing_cycles %0d", test_name, host.closest);
    if (bring_up_cycles > serial_bound)
      fail($sformatf(
           "bring-up took %0d cycles, above the sum of requests times round trip, %0d",
           bring_up_cycles,
           serial_bound
           ));
    links_settled = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  bit          traffic_on;
  int unsigned generators_done;

  // Destination of each endpoint under the permutation, or -1 for uniform
  int          permutation     [BENCH_SLOTS];
  int unsigned vc0_percent;
  int unsigned vc1_percent;
  int unsigned gap_limit;

  function automatic int unsigned pick_dest(input int unsigned source);
    int unsigned dest;
    if (permutation[source] >= 0) return permutation[source];
    do dest = endpoint_slots[$urandom%endpoint_slots.size()]; while (dest == source);
    return dest;
  endfunction

  // The flight computer sends no table-addressed VC0 packets, because a held
  // one would block its own VC0 requests queued behind it at router 0
  function automatic int unsigned pick_vc(input int unsigned source);
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < vc0_percent && source != FC_SLOT) return VC_CONTROL;
    if (roll < vc0_percent + vc1_percent) return VC_ESCAPE;
    return (($urandom % 2) == 0) ? VC_ADAPTIVE_A : VC_ADAPTIVE_B;
  endfunction

  task automatic send_data(input int unsigned source, input int unsigned dest,
                           input int unsigned vc, input int unsigned length);
    hmk_top_packet packet;
    packet = make_packet(source, vc, logical_header(1'($urandom), 1'b0, 12'(dest), 16'($urandom)),
                         length);
    packet.queued_cycle = cycle;
    fabric.add_data_packet(packet, dest);
    tx_queue[source][vc].push_back(packet);
  endtask

  task automatic generator(input int unsigned source, input int unsigned min_length,
                           input int unsigned max_length, input int unsigned target_flits);
    while (traffic_on) begin
      if (queued_flits(source) > target_flits) begin
        @(posedge clk);
        continue;
      end
      send_data(source, pick_dest(source), pick_vc(source),
                min_length + $urandom % (max_length - min_length + 1));
      if (gap_limit != 0) wait_cycles($urandom % gap_limit);
    end
    generators_done++;
  endtask

  task automatic start_traffic(input int unsigned min_length, input int unsigned max_length,
                               input int unsigned target_flits);
    traffic_on = 1;
    generators_done = 0;
    foreach (endpoint_slots[i]) begin
      fork
        automatic int unsigned source = endpoint_slots[i];
        generator(source, min_length, max_length, target_flits);
      join_none
    end
  endtask

  task automatic stop_traffic();
    traffic_on = 0;
    while (generators_done < endpoint_slots.size()) @(posedge clk);
  endtask

  function automatic longint unsigned wait_bound_cycles();
    return longint'(ROUTE_ROUTERS) * QUEUE_FLITS * (packet_timeout_cycles + FORWARD_SLACK);
  endfunction

  // Where an undelivered packet was last seen on the pins
  function automatic string last_seen(hmk_top_packet packet);
    hmk_fabric_track state;
    if (!fabric.track.exists(packet.id)) return packet.describe();
    state = fabric.track[packet.id];
    return $sformatf(
        "%s to slot %0d, last entered router %0d port %0d vc %0d at cycle %0d with header %08h, %0d hops, epoch %0d%s",
        packet.describe(), state.dest_slot, state.router, state.arrival_port, state.arrival_vc,
        state.arrival_cycle, state.header, state.hops, state.epoch, state.stamped ? "" : " (not stamped)");
  endfunction

  // Timer cuts at inputs, counted in IN_TRUNCATION of each port
  int unsigned timer_cuts[ROUTERS][NUM_PORTS];
  int unsigned timer_cut_total;

  // Flits each output of a router sent per VC in a window of cycles
  function automatic void report_outputs(input int unsigned router, input longint unsigned first,
                                         input longint unsigned last);
    for (int p = 1; p < NUM_PORTS; p++) begin
      int unsigned counts[NUM_VCS];
      int unsigned s;
      s = slot_of(router, p);
      for (int v = 0; v < NUM_VCS; v++) begin
        counts[v] = 0;
        foreach (sent_cycles[s][v][i])
          if (sent_cycles[s][v][i] >= first && sent_cycles[s][v][i] <= last) counts[v]++;
      end
      $display("SUMMARY %s:   router %0d port %0d sent %0d, %0d, %0d and %0d flits on VC0 to VC3 in cycles %0d to %0d",
               test_name, router, p, counts[0], counts[1], counts[2], counts[3], first, last);
    end
  endfunction

  // A bulk head that waits out its packet timer at an input is discarded
  // there, counted in IN_TRUNCATION of that port, and counted as left when
  // the input is on a router after its ingress router. Packets outstanding
  // in a quiet fabric are taken as such cuts only when they are bulk, never
  // left the router they last entered, and match the counter of that port
  // exactly, so that the epoch counters can still be checked. A VC0 packet
  // is never taken, because a held VC0 head must not be cut.
  task automatic account_timer_cuts();
    hmk_top_packet   waiting[ROUTERS][NUM_PORTS][$];
    logic     [31:0] count;
    foreach (fabric.sent[i]) begin
      hmk_top_packet   packet;
      hmk_fabric_track state;
      packet = fabric.sent[i];
      if (packet.fate != FATE_DELIVER || packet.at_risk || packet.delivered != 0 ||
          !fabric.track.exists(packet.id))
        continue;
      state = fabric.track[packet.id];
      if (state.exit_slot >= 0) continue;
      waiting[state.router][state.arrival_port].push_back(packet);
    end
    for (int r = 0; r < ROUTERS; r++)
      for (int p = 1; p < NUM_PORTS; p++) begin
        bit bulk;
        if (waiting[r][p].size() == 0) continue;
        local_read(r, port_reg(p, IN_TRUNCATION), count);
        bulk = 1;
        foreach (waiting[r][p][k]) if (waiting[r][p][k].vc == VC_CONTROL) bulk = 0;
        if (!bulk || count != timer_cuts[r][p] + waiting[r][p].size()) begin
          $display("SUMMARY %s: router %0d port %0d IN_TRUNCATION %0d, %0d cuts seen before, %0d packets last seen entering it",
                   test_name, r, p, count, timer_cuts[r][p], waiting[r][p].size());
          continue;
        end
        timer_cuts[r][p] += waiting[r][p].size();
        foreach (waiting[r][p][k]) begin
          hmk_top_packet   packet;
          hmk_fabric_track state;
          packet = waiting[r][p][k];
          state = fabric.track[packet.id];
          packet.at_risk = 1;
          timer_cut_total++;
          if (state.hops != 0 && state.stamped) fabric.left_expected[r][state.epoch][0]++;
          $display("SUMMARY %s: cut by its timer and counted, %s", test_name, last_seen(packet));
          report_outputs(r, state.arrival_cycle,
                         state.arrival_cycle + packet_timeout_cycles + FORWARD_SLACK);
        end
      end
  endtask

  // The wait ends at the update bound W, or earlier once no flit has crossed
  // a router pin for two hops of the packet timer. A packet still inside
  // would have moved or been cut by then, so an outstanding one is lost.
  task automatic drain(input string label);
    int unsigned     waited;
    longint unsigned limit;
    longint unsigned quiet_limit;
    bit              busy;
    bit              quiet;
    int unsigned     cuts_before;
    stop_traffic();
    limit = wait_bound_cycles();
    quiet_limit = 2 * (packet_timeout_cycles + FORWARD_SLACK);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = fabric.outstanding() != 0 || cycle - fabric.last_flit_cycle < QUIET_CYCLES;
      foreach (endpoint_slots[i]) if (!endpoint_idle[endpoint_slots[i]]) busy = 1;
      quiet = cycle - last_pin_flit > quiet_limit;
      if (busy && waited % PROGRESS_CYCLES == 0)
        note($sformatf("%s: draining for %0d cycles, %0d packets outstanding, last flit on a router pin at cycle %0d",
                       label, waited, fabric.outstanding(), last_pin_flit));
    end while (busy && !quiet && waited < limit);
    // A counted cut is still a loss, which no fabric test allows
    if (busy && quiet) begin
      cuts_before = timer_cut_total;
      account_timer_cuts();
      busy = fabric.outstanding() != 0;
      foreach (endpoint_slots[i]) if (!endpoint_idle[endpoint_slots[i]]) busy = 1;
      if (timer_cut_total != cuts_before)
        fail($sformatf("%s: %0d bulk packets cut by their timer and counted, where none may be lost",
                       label, timer_cut_total - cuts_before));
    end
    if (busy)
      fail($sformatf(
           "%s: not drained after %0d cycles (bound %0d, no flit on a router pin for %0d), %0d packets outstanding",
           label,
           waited,
           limit,
           cycle - last_pin_flit,
           fabric.outstanding()
           ));
    else note($sformatf("%s: drained in %0d cycles", label, waited));
  endtask

  // Every sent packet delivered once, and every credit home on every link
  task automatic check_rest(input string label);
    int unsigned missing;
    missing = 0;
    foreach (fabric.sent[i]) begin
      hmk_top_packet packet;
      packet = fabric.sent[i];
      if (packet.fate != FATE_DELIVER || packet.delivered == 1 || packet.at_risk) continue;
      missing++;
      if (missing <= 10) fail($sformatf("%s: %s never delivered", label, last_seen(packet)));
    end
    if (missing > 10) error_count += missing - 10;
    wait_cycles(200);
    for (int s = 0; s < BENCH_SLOTS; s++) begin
      if (port_of(s) == 0) continue;
      if (credit_blind[s])
        $display("SUMMARY %s: router %0d port %0d retrained with lost state, credits not summed after it",
                 label, router_of(s), port_of(s));
      for (int v = 0; v < NUM_VCS; v++) begin
        if (outstanding[s][v] != 0 && !credit_blind[s])
          fail($sformatf(
               "%s: router %0d port %0d vc %0d has %0d credits out at rest",
               label,
               router_of(
                   s
               ),
               port_of(
                   s
               ),
               v,
               outstanding[s][v]
               ));
        if (!is_link(s) && endpoint_count[s][v] != 0)
          fail($sformatf(
               "%s: endpoint slot %0d vc %0d credit count %0d at rest",
               label,
               s,
               v,
               endpoint_count[s][v]
               ));
        if (fabric.link_open[s][v] || fabric.slot_open[s][v])
          fail($sformatf("%s: packet left open at slot %0d vc %0d", label, s, v));
      end
    end
    $display("SUMMARY %s: %0d packets sent, %0d delivered, %0d cut, %0d hops checked", label,
             fabric.sent.size(), fabric.delivered_count, fabric.truncated_count, fabric.hop_checks);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Use case 2: permutation throughput, minimal tables against adaptive ones
  // ---------------------------------------------------------------------------

  // Router-level permutation along single-link pairs where there are any
  function automatic void set_permutation();
    int unsigned target[ROUTERS];
    if (topology == TOPOLOGY_MIXED) target = '{2, 3, 1, 0};
    else target = '{1, 0, 3, 2};
    for (int s = 0; s < BENCH_SLOTS; s++) permutation[s] = -1;
    foreach (endpoint_slots[i])
    permutation[endpoint_slots[i]] =
        slot_of(target[router_of(endpoint_slots[i])], port_of(endpoint_slots[i]));
  endfunction

  task automatic measure(input string label, output real rate);
    real escape_share;
    real misroute_share;
    int unsigned bulk_start;
    int unsigned escaped_start;
    int unsigned misrouted_start;

    for (int s = 0; s < BENCH_SLOTS; s++) begin
      outstanding_sum[s] = 0;
      hint_sum[s] = 0;
      hint_words[s] = 0;
    end
    sample_cycles = 0;
    start_traffic(8, 32, 96);
    wait_cycles(window_cycles / 4);
    bulk_start = fabric.bulk_delivered;
    escaped_start = fabric.bulk_escaped;
    misrouted_start = fabric.bulk_misrouted;
    fabric.window_flits = 0;
    fabric.window_open = 1;
    sampling = 1;
    wait_cycles(window_cycles);
    fabric.window_open = 0;
    sampling = 0;
    rate = real'(fabric.window_flits) / real'(window_cycles) / real'(endpoint_slots.size());
    escape_share = real'(fabric.bulk_escaped - escaped_start) /
        real'(fabric.bulk_delivered - bulk_start + 1);
    misroute_share = real'(fabric.bulk_misrouted - misrouted_start) /
        real'(fabric.bulk_delivered - bulk_start + 1);
    $display("FIGURE %s_%s_rate %0.3f", test_name, label, rate);
    $display("FIGURE %s_%s_escape_share %0.3f", test_name, label, escape_share);
    $display("FIGURE %s_%s_misroute_share %0.3f", test_name, label, misroute_share);

    // Hint each router heard from its neighbors and its credits out per link
    for (int r = 0; r < ROUTERS; r++)
      for (int p = 1; p < NUM_PORTS; p++) begin
        int unsigned s;
        int unsigned heard;
        s = slot_of(r, p);
        if (!is_link(s)) continue;
        heard = peer_slot[s];
        $display(
            "SUMMARY %s %s: router %0d port %0d to router %0d, mean hint heard %0.2f, mean flits out %0.1f",
            test_name, label, r, p, router_of(heard),
            hint_words[heard] == 0 ? 0.0 : real'(hint_sum[heard]) / real'(hint_words[heard]),
            real'(outstanding_sum[s]) / real'(sample_cycles));
      end
    drain(label);
    check_rest(label);
  endtask

  task automatic test_permutation(input topology_e kind);
    real minimal_rate;
    real adaptive_rate;
    real ratio;

    vc0_percent = 0;
    vc1_percent = 0;
    gap_limit   = 0;
    set_permutation();
    bring_up(0, 0);
    measure("minimal", minimal_rate);

    // Same fabric, rows rewritten with the non-minimal ports added
    for (int r = 0; r < ROUTERS; r++) write_tables(r, 1, 0);
    measure("adaptive", adaptive_rate);

    ratio = adaptive_rate / minimal_rate;
    $display("FIGURE %s_ratio %0.2f", test_name, ratio);
    if (ratio * 100.0 < real'(TARGET_RATIO_PERCENT))
      fail($sformatf(
           "adaptive tables give %0.2f times the minimal throughput, target %0.2f",
           ratio,
           real'(TARGET_RATIO_PERCENT) / 100.0
           ));
  endtask

  // ---------------------------------------------------------------------------
  // Use case 5: bring-up and a hitless table update under traffic
  // ---------------------------------------------------------------------------

  // Rows of router 0 for the endpoints of router 2 move their VC0 and minimal
  // ports to the two links toward router 1, which forwards on its own rows
  function automatic route_entry_t detour_entry(input int unsigned dest_slot);
    route_entry_t entry;
    int unsigned  ports [$];
    entry = fabric_entry(FC_ROUTER, dest_slot, 1);
    ports_toward(FC_ROUTER, 1, ports);
    entry.vc0_port = PORT_W'(ports[0]);
    entry.minimal  = '0;
    foreach (ports[i]) entry.minimal[ports[i]] = 1'b1;
    entry.nonminimal = '0;
    return entry;
  endfunction

  task automatic fabric_sum(input int unsigned epoch, output longint unsigned stamped,
                            output longint unsigned left, input int unsigned vc,
                            input bit all_classes = 0);
    logic [31:0] value;
    logic [31:0] stamped_sum;
    logic [31:0] left_sum;
    stamped_sum = 0;
    left_sum = 0;
    for (int r = 0; r < ROUTERS; r++) begin
      host.read(r, epoch_counter(epoch, all_classes ? EC_STAMPED_ALL : EC_STAMPED_VC0), value,
                (r % 2 == 0) ? VC_ESCAPE : vc);
      stamped_sum += value;
      host.read(r, epoch_counter(epoch, all_classes ? EC_LEFT_ALL : EC_LEFT_VC0), value,
                (r % 2 == 0) ? VC_ESCAPE : vc);
      left_sum += value;
    end
    stamped = stamped_sum;
    left = left_sum;
  endtask

  // The fault sums take 224 reads, so they go through the APB slave of each
  // router, which answers in five cycles, rather than in band, where each
  // read is a round trip through the fabric.
  task automatic local_read(input int unsigned router, input logic [15:0] offset,
                            output logic [31:0] value);
    case (router)
      0: gen_router[0].apb.read(offset, value);
      1: gen_router[1].apb.read(offset, value);
      2: gen_router[2].apb.read(offset, value);
      default: gen_router[3].apb.read(offset, value);
    endcase
  endtask

  // Fault sum of the table update, over every port of every router. The
  // unknown count is a level, so it is taken at the end of an update only.
  localparam int unsigned FAULT_COUNTERS = 7;
  localparam logic [15:0] FAULT_OFFSETS[FAULT_COUNTERS] = '{
      IN_HEAD_DISCARD, IN_FLUSH, LINK_REPLAY_TRUNCATED, LINK_REPLAY_UNRESOLVED, IN_TRUNCATION,
      DROP_NO_PORT, LINK_REPLAY_UNKNOWN};
  localparam string FAULT_NAMES[FAULT_COUNTERS] = '{
      "IN_HEAD_DISCARD", "IN_FLUSH", "LINK_REPLAY_TRUNCATED", "LINK_REPLAY_UNRESOLVED",
      "IN_TRUNCATION", "DROP_NO_PORT", "LINK_REPLAY_UNKNOWN"};

  logic [31:0] fault_start[ROUTERS][NUM_PORTS][FAULT_COUNTERS];
  logic [31:0] fault_now  [ROUTERS][NUM_PORTS][FAULT_COUNTERS];

  task automatic read_fault_counters(output int unsigned total, input bit with_unknown);
    logic [31:0] value;
    total = 0;
    for (int r = 0; r < ROUTERS; r++)
      for (int p = 0; p < NUM_PORTS; p++)
        for (int k = 0; k < FAULT_COUNTERS; k++) begin
          value = 0;
          if (FAULT_OFFSETS[k] != LINK_REPLAY_UNKNOWN) local_read(r, port_reg(p, FAULT_OFFSETS[k]), value);
          else if (with_unknown) begin
            local_read(r, port_reg(p, LINK_REPLAY_UNKNOWN), value);
            value = 32'(value[7:0]);
          end
          fault_now[r][p][k] = value;
          total += value;
        end
  endtask

  // Each fault counter that rose during the update, with the undelivered
  // packets last seen entering that port
  function automatic void report_fault_changes();
    int unsigned listed;
    for (int r = 0; r < ROUTERS; r++)
      for (int p = 0; p < NUM_PORTS; p++)
        for (int k = 0; k < FAULT_COUNTERS; k++) begin
          if (fault_now[r][p][k] == fault_start[r][p][k]) continue;
          $display("SUMMARY %s: router %0d port %0d %s rose from %0d to %0d", test_name, r, p,
                   FAULT_NAMES[k], fault_start[r][p][k], fault_now[r][p][k]);
          listed = 0;
          foreach (fabric.sent[i]) begin
            hmk_top_packet packet;
            packet = fabric.sent[i];
            if (packet.fate != FATE_DELIVER || packet.delivered != 0 || packet.truncated ||
                !fabric.track.exists(packet.id))
              continue;
            if (fabric.track[packet.id].router != r || fabric.track[packet.id].arrival_port != p ||
                cycle - fabric.track[packet.id].arrival_cycle < 2 * (packet_timeout_cycles + FORWARD_SLACK))
              continue;
            if (listed < 5) $display("SUMMARY %s:   undelivered %s", test_name, last_seen(packet));
            listed++;
          end
        end
  endfunction

  // Shortfall of each epoch, stamped less left over the fabric, when it was
  // last retired. The counters start equal, so both are zero at first.
  logic [31:0] retired_vc0[2] = '{0, 0};
  logic [31:0] retired_all[2] = '{0, 0};

  int unsigned clones;

  // Double-bit upset in the head of one VC0 packet during an update. The
  // packet goes from the flight computer to router 1 and is stamped with the
  // old epoch at router 0. Its head is hit in the input buffer of router 1
  // (hmk_fabric_head_upset.sv), where it must be discarded and counted.
  hmk_top_packet   upset_packet;
  int unsigned     upset_router;
  int unsigned     upset_port;
  longint unsigned upset_sent;

  task automatic send_upset_packet(input logic old_epoch);
    int unsigned dest;
    int unsigned waited;
    int unsigned  exit_port;
    route_entry_t entry;
    dest = slot_of(1, 2);
    entry = fabric_entry(FC_ROUTER, dest, 1);
    exit_port = entry.vc0_port;
    upset_router = router_of(peer_slot[slot_of(FC_ROUTER, exit_port)]);
    upset_port = port_of(peer_slot[slot_of(FC_ROUTER, exit_port)]);

    // The epoch bit is sent set, so only the copy stamped with epoch 0 is hit
    if (old_epoch != 1'b0) fail("head upset: the marked head must be stamped with epoch 0");
    upset_packet = make_packet(FC_SLOT, VC_CONTROL, logical_header(1'b1, 1'b0, 12'(dest), 16'h0),
                               4);
    upset_packet.id = upset_id;
    upset_packet.data[0] = {upset_packet.data[0][63:32], upset_id};
    upset_packet.queued_cycle = cycle;
    upset_packet.at_risk = 1;
    fabric.add_data_packet(upset_packet, dest);
    tx_queue[FC_SLOT][VC_CONTROL].push_back(upset_packet);
    upset_sent = cycle;

    // Stamped before the hold is set
    waited = 0;
    while (upset_packet.tx_head_cycle == NO_CYCLE && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (upset_packet.tx_head_cycle == NO_CYCLE)
      fail("head upset: the marked packet did not leave router 0");
    wait_cycles(200);
  endtask

  // The upset packet must end where it was hit, and no other old-epoch VC0
  // packet may still be inside the fabric when the hold is cleared
  function automatic void check_upset_release(input logic old_epoch);
    int unsigned remaining;
    remaining = 0;
    foreach (fabric.sent[i]) begin
      hmk_top_packet   packet;
      hmk_fabric_track state;
      packet = fabric.sent[i];
      if (packet.vc != VC_CONTROL || packet == upset_packet || !fabric.track.exists(packet.id))
        continue;
      state = fabric.track[packet.id];
      if (state.stamped && state.epoch == old_epoch && state.exit_slot < 0) remaining++;
    end
    if (remaining != 0)
      fail($sformatf("head upset: %0d old-epoch VC0 packets still inside at the release", remaining));
    if (upset_packet.delivered != 0 || upset_packet.truncated)
      fail($sformatf("head upset: %s delivered %0d times, cut %0d", upset_packet.describe(),
                     upset_packet.delivered, upset_packet.truncated));
    if (!fabric.track[upset_id].stamped || fabric.track[upset_id].epoch != old_epoch ||
        fabric.track[upset_id].router != upset_router || fabric.track[upset_id].exit_slot >= 0)
      fail($sformatf(
           "head upset: %s stamped %0d with epoch %0d, last entered router %0d, expected router %0d",
           upset_packet.describe(),
           fabric.track[upset_id].stamped,
           fabric.track[upset_id].epoch,
           fabric.track[upset_id].router,
           upset_router
           ));
  endfunction

  function automatic void report_wait(input string kind, input logic [31:0] shortfall,
                                      input logic [31:0] kept, input longint unsigned hold_set,
                                      inout longint unsigned reported);
    if (cycle - reported < PROGRESS_CYCLES) return;
    reported = cycle;
    note($sformatf("update: %0d cycles after the hold, old epoch %s shortfall %0d, kept %0d",
                   cycle - hold_set, kind, shortfall, kept));
  endfunction

  task automatic table_update(input int unsigned wait_limit, input int unsigned hold_extra);
    logic            old_epoch;
    logic            new_epoch;
    longint unsigned start;
    longint unsigned flip_start      [ROUTERS];
    longint unsigned stamped;
    longint unsigned left;
    longint unsigned hold_set;
    longint unsigned balanced;
    int unsigned     requests_before;
    int unsigned     reads;
    int unsigned     faults_before;
    int unsigned     faults_after;
    int unsigned     expected_loss;
    logic     [31:0] discards;
    logic     [31:0] shortfall;
    logic     [31:0] excess;
    longint unsigned retired;
    longint unsigned reported;
    hmk_top_model    model;

    start = cycle;
    old_epoch = fabric.router_model[0].active_epoch;
    new_epoch = !old_epoch;

    // Clone walk, then the changed rows into the inactive half
    for (int r = 0; r < ROUTERS; r++) host.write(r, TABLE_CMD, TABLE_CMD_CLONE);
    clones++;
    for (int r = 0; r < ROUTERS; r++) begin
      host.clone_wait(r, clones);
      model = fabric.router_model[r];
      for (int row = 0; row < TABLE_ROWS; row++) begin
        model.half[new_epoch][row] = model.half[old_epoch][row];
        model.programmed[new_epoch][row] = model.programmed[old_epoch][row];
      end
    end
    for (int dest = 1; dest <= 3; dest++)
      host.write_row(FC_ROUTER, slot_of(2, dest), new_epoch, detour_entry(slot_of(2, dest)));
    read_fault_counters(faults_before, 0);
    fault_start = fault_now;
    expected_loss = 0;
    if (upset_planned) begin
      send_upset_packet(old_epoch);
      upset_planned = 0;
      expected_loss = 1;
    end

    // Hold, flip, wait for the old epoch's VC0 packets, release. Even routers
    // get their requests on VC1 and odd ones on VC0, both path-addressed.
    for (int r = 0; r < ROUTERS; r++)
      host.write(r, VC0_HOLD, 1, (r % 2 == 0) ? VC_ESCAPE : VC_CONTROL);
    hold_set = cycle;

    // The change is recorded open-ended before the request goes out, because
    // packets stamped with the new epoch can leave before the response is back
    for (int r = 0; r < ROUTERS; r++) begin
      flip_start[r] = cycle;
      fabric.epochs[r].change(flip_start[r], 64'hFFFF_FFFF_FFFF_FFFF, new_epoch);
      host.write(r, ACTIVE_EPOCH, 32'(new_epoch), (r % 2 == 0) ? VC_ESCAPE : VC_CONTROL);
      fabric.epochs[r].close_change(cycle);
      fabric.router_model[r].active_epoch = new_epoch;
    end

    // Old-epoch packets still route on the half that just went inactive
    rewrite_row(old_epoch);

    requests_before = host.next_tag;
    host.slowest = 0;
    reads = 0;
    balanced = 0;
    reported = hold_set;
    do begin
      fabric_sum(old_epoch, stamped, left, VC_CONTROL);
      reads++;
      if (32'(stamped - left) == retired_vc0[old_epoch]) balanced = cycle;
      else report_wait("VC0", 32'(stamped - left), retired_vc0[old_epoch], hold_set, reported);
    end while (balanced == 0 && cycle - hold_set < wait_limit);

    // A packet lost before it left keeps the VC0 sums apart until the bound
    if (expected_loss != 0) begin
      if (balanced != 0)
        fail("head upset: old epoch VC0 sums met although the marked packet was lost");
      else if (32'(stamped - left) - retired_vc0[old_epoch] != expected_loss)
        fail($sformatf(
             "head upset: old epoch VC0 shortfall %0d at the bound, %0d kept, expected %0d more",
             32'(stamped - left),
             retired_vc0[old_epoch],
             expected_loss
             ));
      check_upset_release(old_epoch);
    end else if (balanced == 0) begin
      fail($sformatf(
           "update: old epoch VC0 stamped %0d, left %0d after %0d cycles, shortfall %0d at the last retirement",
           32'(stamped),
           32'(left),
           wait_limit,
           retired_vc0[old_epoch]
           ));
    end

    // Keep the hold past the packet timeout, so held heads would be cut if the
    // timer ran under the hold. The flight computer keeps reading meanwhile.
    while (balanced != 0 && cycle - balanced < hold_extra)
      fabric_sum(old_epoch, stamped, left, VC_CONTROL);
    for (int r = 0; r < ROUTERS; r++)
      host.write(r, VC0_HOLD, 0, (r % 2 == 0) ? VC_ESCAPE : VC_CONTROL);

    $display("FIGURE %s_update_cycles %0d", test_name, cycle - start);
    $display("FIGURE %s_hold_cycles %0d", test_name, cycle - hold_set);
    if (balanced != 0) $display("FIGURE %s_vc0_balance_cycles %0d", test_name, balanced - hold_set);
    else $display("SUMMARY %s: old epoch VC0 sums apart at the wait bound", test_name);
    $display("FIGURE %s_hold_slowest_response_cycles %0d", test_name, host.slowest);
    $display("SUMMARY %s: old epoch VC0 sums at the release, stamped %08h, left %08h", test_name,
             32'(stamped), 32'(left));
    $display("SUMMARY %s: %0d balance rounds, %0d requests answered during the hold", test_name,
             reads, host.next_tag - requests_before);

    // Retire the old epoch once every class has left or the bound has run
    // out. Losses beyond the fault sum are a fabric fault. The shortfalls
    // then become the reference of the next update on this epoch.
    retired = 0;
    reported = cycle;
    do begin
      fabric_sum(old_epoch, stamped, left, VC_CONTROL, 1);
      if (32'(stamped - left) == retired_all[old_epoch]) retired = cycle;
      else report_wait("all-class", 32'(stamped - left), retired_all[old_epoch], hold_set, reported);
    end while (retired == 0 && cycle - hold_set < wait_limit);
    read_fault_counters(faults_after, 1);
    report_fault_changes();
    shortfall = 32'(stamped - left);
    excess = shortfall - retired_all[old_epoch];
    if (excess > faults_after - faults_before)
      fail($sformatf(
           "update: old epoch shortfall %0d, %0d at the last retirement, fault sum grew by %0d",
           shortfall,
           retired_all[old_epoch],
           faults_after - faults_before
           ));
    if (expected_loss != 0) begin
      if (excess != expected_loss || faults_after - faults_before != expected_loss)
        fail($sformatf(
             "head upset: shortfall grew by %0d and the fault sum by %0d, expected %0d each",
             excess,
             faults_after - faults_before,
             expected_loss
             ));
      local_read(upset_router, port_reg(upset_port, IN_HEAD_DISCARD), discards);
      if (discards != 1)
        fail($sformatf("head upset: router %0d IN_HEAD_DISCARD[%0d] %0d, expected 1", upset_router,
                       upset_port, discards));
      $display("SUMMARY %s: head of %s hit at router %0d port %0d, discarded and counted",
               test_name, upset_packet.describe(), upset_router, upset_port);
    end
    retired_all[old_epoch] = shortfall;
    fabric_sum(old_epoch, stamped, left, VC_CONTROL);
    retired_vc0[old_epoch] = 32'(stamped - left);
    $display("SUMMARY %s: epoch %0d retired with shortfalls %0d (VC0) and %0d, fault sum %0d to %0d",
             test_name, old_epoch, retired_vc0[old_epoch], retired_all[old_epoch], faults_before,
             faults_after);
  endtask

  // A bulk row of router 1 rewritten in one half while packets target it.
  // VC0 keeps its port, so only bulk packets change their path.
  task automatic rewrite_row(input logic epoch);
    route_entry_t entry;
    int unsigned  dest;
    int unsigned  ports [$];
    dest  = slot_of(3, 1);
    entry = fabric.router_model[1].half[epoch][dest];
    ports_toward(1, 0, ports);
    entry.minimal = '0;
    foreach (ports[i]) entry.minimal[ports[i]] = 1'b1;
    entry.nonminimal = '0;
    host.write_row(1, dest, epoch, entry);
  endtask

  // Counters start at epoch_preset, so every expected value is offset by it.
  // With a preset the wrap test also needs every counter that counted more
  // than its distance to 2^32 to have passed through zero.
  task automatic check_epoch_counters();
    logic        [31:0] value;
    logic        [31:0] expected;
    int unsigned        counts   [4];
    logic        [15:0] offsets  [4];
    string              names    [4];
    int unsigned        wrapped;
    offsets = '{EC_STAMPED_ALL, EC_STAMPED_VC0, EC_LEFT_ALL, EC_LEFT_VC0};
    names   = '{"STAMPED_ALL", "STAMPED_VC0", "LEFT_ALL", "LEFT_VC0"};
    wrapped = 0;
    for (int r = 0; r < ROUTERS; r++)
      for (int e = 0; e < 2; e++) begin
        counts = '{fabric.stamped_expected[r][e][0], fabric.stamped_expected[r][e][1],
                   fabric.left_expected[r][e][0], fabric.left_expected[r][e][1]};
        for (int k = 0; k < 4; k++) begin
          expected = epoch_preset + 32'(counts[k]);
          host.read(r, epoch_counter(e, offsets[k]), value);
          if (value !== expected)
            fail($sformatf(
                 "router %0d %s epoch %0d: read %08h, expected %08h (preset %08h plus %0d)",
                 r,
                 names[k],
                 e,
                 value,
                 expected,
                 epoch_preset,
                 counts[k]
                 ));
          if (expected < epoch_preset) wrapped++;
        end
      end
    if (epoch_preset != 0) begin
      $display("SUMMARY %s: %0d of %0d epoch counters wrapped from preset %08h", test_name,
               wrapped, ROUTERS * 8, epoch_preset);
      if (wrapped == 0) fail("wrap: no epoch counter passed through zero");
    end
    for (int r = 0; r < ROUTERS; r++)
      for (int p = 1; p < NUM_PORTS; p++)
        host.read_expect(r, port_reg(p, IN_TRUNCATION), timer_cuts[r][p],
                         $sformatf("IN_TRUNCATION port %0d", p));
  endtask

  // PACKET_TIMEOUT is shortened to HELD_TIMEOUT unless +packet_timeout gives
  // another value, where 0 leaves the register at its reset value
  task automatic test_update(input int unsigned updates);
    int unsigned packet_timeout;
    if (!$value$plusargs("packet_timeout=%d", packet_timeout)) packet_timeout = HELD_TIMEOUT;
    vc0_percent = 30;
    vc1_percent = 15;
    gap_limit   = 32;
    for (int s = 0; s < BENCH_SLOTS; s++) permutation[s] = -1;
    bring_up(1, packet_timeout);
    start_traffic(1, 16, 32);
    wait_cycles(window_cycles / 2);
    for (int u = 0; u < updates; u++) begin
      table_update(wait_bound, 2 * packet_timeout_cycles + 200);
      wait_cycles(window_cycles / 4);
      rewrite_row(fabric.router_model[1].active_epoch);
      wait_cycles(window_cycles / 4);
    end
    drain("update");
    check_rest("update");
    check_epoch_counters();
    check_held();
    $display("SUMMARY %s: lookups of a row rewritten under them: %0d old row only, %0d new row only, %0d either",
             test_name, fabric.rewrite_old_only, fabric.rewrite_new_only, fabric.rewrite_either);
  endtask

  // Some held VC0 heads must have outlasted the packet timeout at ingress
  function automatic void check_held();
    int unsigned held;
    held = 0;
    foreach (fabric.sent[i])
    if (fabric.sent[i].vc == VC_CONTROL && fabric.sent[i].tx_head_cycle != NO_CYCLE &&
        fabric.sent[i].tx_head_cycle > fabric.sent[i].queued_cycle + packet_timeout_cycles + 62)
      held++;
    $display("SUMMARY %s: %0d VC0 packets waited past PACKET_TIMEOUT at ingress, %0d cut",
             test_name, held, fabric.truncated_count);
    $display("FIGURE %s_timer_cuts %0d", test_name, timer_cut_total);
    if (held == 0)
      fail("update: no VC0 head was held past PACKET_TIMEOUT, so the hold is untested");
  endfunction

`include "hmk_fabric_group_tests.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned updates;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fab_update";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400000;
    if (!$value$plusargs("window=%d", window_cycles)) window_cycles = 4000;
    if (!$value$plusargs("updates=%d", updates)) updates = 1;
    if (!$value$plusargs("epoch_preset=%h", epoch_preset)) epoch_preset = 0;
    if (!$value$plusargs("wait_bound=%d", wait_bound)) wait_bound = 20000;
    upset_planned = $value$plusargs("head_upset=%h", upset_id);
    void'($urandom(seed));
    reset_bench();
    fabric = new();
    scoreboard = fabric;
    host = new(gen_router[FC_ROUTER].apb, fabric);
    build_topology(test_name.substr(0, 12) == "fab_uc2_pairs" ? TOPOLOGY_PAIRS : TOPOLOGY_MIXED);
    for (int s = 0; s < BENCH_SLOTS; s++)
    for (int d = 0; d < 2; d++) serdes_latency[d][s] = 2 + $urandom % 5;
    for (int s = 0; s < BENCH_SLOTS; s++) for (int v = 0; v < NUM_VCS; v++) outstanding[s][v] = 0;
    cycle = 0;
    error_count = 0;
    clones = 0;
    last_pin_flit = 0;
    timer_cut_total = 0;
    for (int r = 0; r < ROUTERS; r++) for (int p = 0; p < NUM_PORTS; p++) timer_cuts[r][p] = 0;
    traffic_on = 0;
    sampling = 0;
    links_settled = 0;
    retrain_allowed = 0;
    phase = 0;
    for (int s = 0; s < BENCH_SLOTS; s++) begin
      watched[s] = 0;
      rx_expected[s] = 0;
      tx_token[s] = -1;
      rx_token[s] = -1;
      credit_blind[s] = 0;
      init_arrival[s] = NO_CYCLE;
      for (int k = 0; k < PHASES; k++) begin
        vc0_heads[s][k] = 0;
        first_vc0_head[s][k] = NO_CYCLE;
      end
    end
    if (test_name.substr(0, 8) == "fab_group") begin
      watch_group();
      retrain_allowed = test_name != "fab_group_short";
    end

    rst_core_n = 1'b0;
    endpoint_rst_next_n = 1'b0;
    wait_cycles(RESET_CYCLES - 1);
    endpoint_rst_next_n <= 1'b1;
    wait_cycles(1);
    rst_core_n <= 1'b1;
    reset_end_cycle = cycle;

    case (test_name)
      "fab_uc2_pairs", "fab_uc2_pairs_full": test_permutation(TOPOLOGY_PAIRS);
      "fab_uc2_mixed", "fab_uc2_mixed_full": test_permutation(TOPOLOGY_MIXED);
      "fab_update", "fab_update_full", "fab_update_wrap", "fab_update_head_double":
      test_update(updates);
      "fab_group_death": test_group(GROUP_DEATH);
      "fab_group_oneway": test_group(GROUP_ONEWAY);
      "fab_group_short": test_group(GROUP_SHORT);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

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

  initial begin
    wait_cycles(RESET_CYCLES);
    wait_cycles(watchdog_cycles);
    fail($sformatf("watchdog: %0d cycles", watchdog_cycles));
    finish_test();
  end

endmodule
