// =============================================================================
// hmk_outq_tb.sv
// Output queue against a downstream buffer model
// =============================================================================

module hmk_outq_tb;
  import hmk_pkg::*;
  import hmk_switch_tb_pkg::*;

  localparam int unsigned PORT = 3;
  localparam int unsigned MAX_PACKETS = 8192;
  localparam int unsigned FLIGHT = 1;
  localparam int unsigned WATCHDOG = 400000;

  typedef enum int {
    CLEAN,
    FLIP_ONE,
    FLIP_CHECK,
    FLIP_TWO,
    WRONG_PORT,
    SKIP_INDEX
  } damage_e;

  typedef struct {
    int      packet;
    int      index;
    kind_e   kind;
    damage_e damage;
    bit      spend;
    bit      parked;
  } item_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  hmk_xbar_if in ();
  hmk_outcredit_if credit ();
  hmk_credit_if rx_credit ();
  hmk_mirror_if mirror ();
  hmk_txq_if tx ();
  hmk_cfg_if cfg ();

  logic         [ESTIMATE_W-1:0] estimate;
  logic         [    HINT_W-1:0] hint;
  outq_events_t                  events;
  logic                          vote_corrected;

  hmk_outq #(
      .PORT      (PORT),
      .LANE_DEPTH(OUTQ_LANE_DEPTH),
      .IN_FLIGHT (OUTQ_IN_FLIGHT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in            (in),
      .credit        (credit),
      .rx_credit     (rx_credit),
      .mirror        (mirror),
      .tx            (tx),
      .cfg           (cfg),
      .estimate      (estimate),
      .hint          (hint),
      .port_dead     (dead),
      .events        (events),
      .dead_heads    (dead_heads),
      .vote_corrected(vote_corrected)
  );

  logic       live;
  logic       dead = 1'b0;
  logic       enabled = 1'b1;
  logic [1:0] dead_heads;

  always_comb begin
    cfg.cfg                 = '0;
    cfg.cfg.port_enable     = '1;
    cfg.cfg.port_enable[PORT] = enabled;
    cfg.cfg.edge_port       = '0;
    cfg.cfg.edge_port[PORT] = 1'b1;
    cfg.port_live           = '1;
    cfg.port_dead           = '0;
    cfg.port_live[PORT]     = live;
  end

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  int                 packet_count;
  int                 packet_vc         [MAX_PACKETS];
  int                 packet_length     [MAX_PACKETS];
  rewrite_t           packet_rewrite    [MAX_PACKETS];
  logic        [63:0] packet_head       [MAX_PACKETS];
  int                 packet_received   [MAX_PACKETS];
  int                 packet_granted    [MAX_PACKETS];
  int                 packet_expect     [MAX_PACKETS];
  bit                 packet_done       [MAX_PACKETS];
  bit                 packet_cut        [MAX_PACKETS];
  bit                 packet_loose      [MAX_PACKETS];

  item_t              stream            [    NUM_VCS] [$];
  item_t              flight            [          $];
  bit                 flight_valid      [          $];

  int                 down_count        [    NUM_VCS];
  int                 down_open         [    NUM_VCS];
  int                 park_left         [    NUM_VCS];
  int                 parked            [    NUM_VCS];
  int                 give_left         [    NUM_VCS];
  bit                 use_parked;
  int                 credit_rate;
  int                 ready_rate;
  int                 stall_left;
  bit                 allow_stalls;
  bit                 granting;
  bit                 quiet;
  bit                 hold_tx;
  bit                 last_tx;
  int                 last_tx_packet;
  bit                 last_in_control;

  int unsigned        errors;
  int unsigned        in_reset;
  int unsigned        cycle;
  int unsigned        corrected_events;
  int unsigned        xbar_error_events;
  int unsigned        sent_flits;
  int unsigned        leave_events;
  int unsigned        leave_epoch_events;
  int unsigned        vote_pulses;
  int unsigned        dead_head_count;
  string              test_name;
  int unsigned        seed;

  task automatic fail(input string message);
    errors++;
    if (errors < 12) $display("ERROR @%0d: %s", cycle, message);
  endtask

  function automatic int add_packet(input int vc, input int length);
    int id;
    id                  = packet_count++;
    packet_vc[id]       = vc;
    packet_length[id]   = length;
    packet_rewrite[id]  = rewrite_t'($urandom_range(0, 15));
    packet_head[id]     = {1'b0, $urandom_range(0, 1) == 1, 30'($urandom()), 16'(id), 16'h0000};
    packet_received[id] = 0;
    packet_granted[id]  = 0;
    packet_expect[id]   = length;
    packet_done[id]     = 0;
    packet_cut[id]      = 0;
    packet_loose[id]    = 0;
    for (int i = 0; i < length; i++) begin
      stream[vc].push_back('{packet: id, index: i, kind: kind_of(i, length), damage: CLEAN,
                           spend: 1, parked: 0});
    end
    return id;
  endfunction

  function automatic xbar_word_t word_of(input item_t item);
    xbar_flit_t fields;
    xbar_word_t word;
    fields.rewrite = is_start(item.kind) ? packet_rewrite[item.packet] : '0;
    fields.vc = VC_W'(packet_vc[item.packet]);
    fields.port = PORT_W'(PORT);
    fields.index = INDEX_W'(item.index);
    fields.flit.kind = item.kind;
    fields.flit.data = (item.index == 0 && item.kind != KIND_ERROR) ? packet_head[item.packet]
                                                                   : body_data(item.packet,
                                                                               item.index);
    if (item.damage == WRONG_PORT) fields.port = PORT_W'(PORT + 1);
    if (item.damage == SKIP_INDEX) fields.index = INDEX_W'(item.index + 1);
    word = make_xbar_word(fields);
    case (item.damage)
      FLIP_ONE:   word.flit.flit.data[33] ^= 1'b1;
      FLIP_CHECK: word.check[2] ^= 1'b1;
      FLIP_TWO: begin
        word.flit.flit.data[12] ^= 1'b1;
        word.flit.index[1] ^= 1'b1;
      end
      default:    ;
    endcase
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Allocator and crossbar stand-in
  // ---------------------------------------------------------------------------

  // One grant per cycle to a VC with a credit, spent at the grant; the flit
  // reaches the queue FLIGHT cycles later, as through the crossbar. A test
  // can lengthen the flight to that of the build, and add the pick stage of
  // the switch, which picks a flit of an open packet on the flag of the
  // cycle before its grant. A head is picked without a credit.
  bit                 pick_stage;
  logic [NUM_VCS-1:0] flag_before;

  task automatic drive();
    item_t item;
    bit    granted;
    item            = '{packet: 0, index: 0, kind: KIND_NULL, damage: CLEAN, spend: 0, parked: 0};
    credit.spend        = 1'b0;
    credit.spend_vc     = '0;
    credit.give_back    = 1'b0;
    credit.give_back_vc = '0;
    granted             = 0;

    // Credit assigner stand-in: credits drawn ahead and parked, used by later
    // flits without a spend, or handed back unused
    for (int v = 0; v < NUM_VCS; v++) begin
      if (park_left[v] > 0 && credit.available[v] && !credit.spend) begin
        credit.spend    = 1'b1;
        credit.spend_vc = VC_W'(v);
        park_left[v]--;
        parked[v]++;
      end
      if (give_left[v] > 0 && parked[v] > 0 && !credit.give_back) begin
        credit.give_back    = 1'b1;
        credit.give_back_vc = VC_W'(v);
        give_left[v]--;
        parked[v]--;
      end
    end

    if (granting && !credit.spend) begin
      int start;
      start = $urandom_range(0, NUM_VCS - 1);
      for (int k = 0; k < NUM_VCS && !granted; k++) begin
        int v;
        v = (k == 0 && stream[VC_CONTROL].size() > 0) ? VC_CONTROL : (start + k) % NUM_VCS;
        if (stream[v].size() > 0) begin
          bit picked;
          item   = stream[v][0];
          picked = !pick_stage || is_start(item.kind) || flag_before[v];
          if (item.spend && use_parked && parked[v] > 0) begin
            void'(stream[v].pop_front());
            item.parked = 1;
            parked[v]--;
            granted = 1;
          end else if ((credit.available[v] && picked) || (!item.spend && credit.dead)) begin
            void'(stream[v].pop_front());
            if (item.kind != KIND_ERROR) packet_granted[item.packet]++;
            credit.spend    = item.spend;
            credit.spend_vc = VC_W'(v);
            granted         = 1;
          end
        end
      end
    end
    flag_before = credit.available;
    flight.push_back(item);
    flight_valid.push_back(granted);

    in.valid = flight_valid[0] && rst_n;
    in.word  = flight_valid[0] ? word_of(flight[0]) : '0;
    in.paid  = flight_valid[0] && flight[0].spend;

    if (allow_stalls && stall_left == 0 && $urandom_range(0, 999) < 8) begin
      stall_left = $urandom_range(1, 40);
    end
    tx.ready = (stall_left == 0) && ($urandom_range(0, 99) < ready_rate) && !quiet && !hold_tx &&
        !(link_words && control_word());
    if (stall_left > 0) stall_left--;

    rx_credit.valid = 1'b0;
    rx_credit.vc    = '0;
    if (!quiet && $urandom_range(0, 99) < credit_rate) begin
      int start;
      start = $urandom_range(0, NUM_VCS - 1);
      for (int k = 0; k < NUM_VCS; k++) begin
        int v;
        v = (start + k) % NUM_VCS;
        if (!rx_credit.valid && down_count[v] > 0) begin
          rx_credit.valid = 1'b1;
          rx_credit.vc    = VC_W'(v);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Link control words
  // ---------------------------------------------------------------------------

  // A cycle in which the transmitter sends a control word and takes no flit.
  // The heartbeat leaves 31 cycles after the control word before it, and an
  // error can queue NAK, REPLAY, INIT_ACK and ACK back to back.
  localparam int unsigned HEARTBEAT_GAP = DEFAULT_HEARTBEAT_PERIOD / 2 - 1;
  localparam int unsigned CONTROL_RUN = 4;

  bit          link_words;
  int          control_left;
  int          since_control;
  int unsigned control_runs  [CONTROL_RUN];

  function automatic bit control_word();
    if (control_left == 0) begin
      if (since_control + 1 >= HEARTBEAT_GAP) begin
        control_left = 1;
      end else if ($urandom_range(0, 99) < 2) begin
        control_left = $urandom_range(1, CONTROL_RUN);
      end
      if (control_left > 0) control_runs[control_left-1]++;
    end
    if (control_left > 0) begin
      control_left--;
      since_control = 0;
      return 1;
    end
    since_control++;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Downstream buffer and scoreboard
  // ---------------------------------------------------------------------------

  task automatic receive(input int w, input flit_t flit);
    int shared;
    int id;
    int index;
    shared = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (down_count[v] > VC_RESERVED) shared += down_count[v] - VC_RESERVED;
    end
    if (!(down_count[w] < VC_RESERVED || shared < SHARED_POOL)) begin
      fail($sformatf("credit violation on VC %0d", w));
    end
    down_count[w]++;
    sent_flits++;

    if (flit.kind == KIND_ERROR) begin
      id = down_open[w];
      if (id < 0) begin
        fail($sformatf("error end mark on VC %0d with no packet open", w));
        return;
      end
      if (packet_received[id] != packet_expect[id]) begin
        fail($sformatf(
             "packet %0d cut after %0d flits, expected %0d",
             id,
             packet_received[id],
             packet_expect[id]
             ));
      end
      if (flit.data !== '0) fail("error end mark carries data");
      packet_cut[id]  = 1;
      packet_done[id] = 1;
      down_open[w]    = -1;
      return;
    end
    id    = int'(flit.data[31:16]);
    index = int'(flit.data[15:0]);
    if (id >= packet_count || packet_vc[id] != w) begin
      fail($sformatf("unknown flit on VC %0d: %h", w, flit.data));
      return;
    end
    if (packet_received[id] >= packet_expect[id] && !packet_loose[id]) begin
      fail($sformatf("packet %0d flit %0d passed a cut", id, packet_received[id]));
    end
    if (is_start(flit.kind)) begin
      logic [63:0] expected;
      expected = rewrite_head(packet_head[id], packet_rewrite[id]);
      if (down_open[w] >= 0) fail($sformatf("packet %0d interleaves on VC %0d", id, w));
      if (flit.data !== expected)
        fail($sformatf("packet %0d head %h expected %h", id, flit.data, expected));
    end else begin
      if (down_open[w] != id) fail($sformatf("packet %0d flit out of place on VC %0d", id, w));
      if (index != packet_received[id])
        fail($sformatf("packet %0d index %0d expected %0d", id, index, packet_received[id]));
      if (flit.data !== body_data(id, index)) fail($sformatf("packet %0d body corrupted", id));
    end
    if (flit.kind != kind_of(packet_received[id], packet_length[id])) begin
      fail($sformatf("packet %0d flit %0d kind %s", id, packet_received[id], flit.kind.name()));
    end
    packet_received[id]++;
    down_open[w] = is_end(flit.kind) ? -1 : id;
    if (is_end(flit.kind)) packet_done[id] = 1;
  endtask

  // Link cycles free of control words, and the idle ones among them. A
  // handover is idle when a free cycle passes between a tail and the next head.
  bit          measuring;
  bit          handover_open;
  bit          handover_idle;
  int unsigned free_cycles;
  int unsigned idle_cycles;
  int unsigned handovers;
  int unsigned idle_handovers;

  function automatic void measure_link();
    if (!tx.ready) return;
    free_cycles++;
    if (!tx.valid) begin
      idle_cycles++;
      if (handover_open) handover_idle = 1;
      return;
    end
    if (handover_open && is_start(tx.flit.kind)) begin
      handovers++;
      if (handover_idle) idle_handovers++;
    end
    handover_open = is_end(tx.flit.kind);
    handover_idle = 0;
  endfunction

  task automatic sample ();
    corrected_events += events.ecc_corrected;
    xbar_error_events += events.xbar_error;
    leave_events += events.leave;
    leave_epoch_events += events.leave_epoch;
    vote_pulses += vote_corrected;
    dead_head_count += dead_heads;
    if (credit.spend && !credit.available[credit.spend_vc]) fail("spend without a credit");
    if (tx.valid && dead) fail("flit sent on a dead port");
    if (dead && (credit.available != '0)) fail("dead port offers a credit");
    if (!rst_n && in_reset > 0 && (tx.valid || credit.dead)) fail("output active during reset");
    last_tx         = tx.valid && tx.ready;
    last_tx_packet  = last_tx ? int'(tx.flit.data[31:16]) : -1;
    last_in_control = in.valid && (in.word.flit.vc == VC_W'(VC_CONTROL));
    if (last_tx && tx.vc == VC_W'(VC_CONTROL)) last_tx_packet = int'(tx.flit.data[31:16]);
    if (measuring) measure_link();
    if (tx.valid && tx.ready) receive(int'(tx.vc), tx.flit);
    if (rx_credit.valid) down_count[int'(rx_credit.vc)]--;
    void'(flight.pop_front());
    void'(flight_valid.pop_front());
  endtask

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED %s: watchdog", test_name);
    $fatal(1);
  end

  // One process drives and samples every cycle, so the tests only wait
  bit running;

  initial begin
    wait (running);
    forever begin
      @(negedge clk);
      drive();
      #2 sample ();
      @(posedge clk);
      #1 mirror.load = 1'b0;
      quiet    = 0;
      in_reset = rst_n ? 0 : in_reset + 1;
      cycle++;
    end
  end

  task automatic step();
    int unsigned now;
    now = cycle;
    wait (cycle != now);
  endtask

  function automatic bit streams_empty();
    for (int v = 0; v < NUM_VCS; v++) if (stream[v].size() > 0) return 0;
    return 1;
  endfunction

  // Runs until every stream is sent, the queue is empty and every credit is
  // back, then checks that the mirror has returned to zero
  task automatic settle(input int limit);
    int quiet;
    quiet = 0;
    allow_stalls = 0;
    ready_rate = 100;
    credit_rate = 100;
    while (quiet < 40 && cycle < limit) begin
      bit idle;
      idle = streams_empty() && !last_tx && (&dut.queue_empty) && !dut.fix_q[0].valid
          && !dut.fix_q[1].valid;
      foreach (flight_valid[k]) if (flight_valid[k]) idle = 0;
      for (int v = 0; v < NUM_VCS; v++) if (down_count[v] != 0) idle = 0;
      quiet = idle ? quiet + 1 : 0;
      step();
    end
    if (quiet < 40) fail("queue did not settle");
    for (int v = 0; v < NUM_VCS; v++) begin
      if (dut.mirror_q.count[v] != '0)
        fail($sformatf("mirror VC %0d holds %0d after settling", v, dut.mirror_q.count[v]));
      if (!credit.available[v]) fail($sformatf("VC %0d not available after settling", v));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Random traffic and credits, replay stalls and peer restarts
  task automatic test_credit();
    allow_stalls = 1;
    for (int round = 0; round < 6; round++) begin
      for (int n = 0; n < 150; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(1, 32)));
      credit_rate = $urandom_range(10, 100);
      ready_rate  = $urandom_range(60, 100);
      repeat ($urandom_range(300, 1500)) step();

      // Peer restarts with its buffer held. Open packets lose their rest.
      granting = 0;
      repeat (FLIGHT + 1) step();
      quiet       = 1;
      mirror.load = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) begin
        mirror.count[v] = HELD_W'(down_count[v]);
        if (down_open[v] >= 0) begin
          packet_expect[down_open[v]] = packet_received[down_open[v]];
          packet_done[down_open[v]]   = 1;
          down_open[v]                = -1;
        end
      end
      step();
      granting = 1;
    end
    settle(cycle + 60000);
  endtask

  // Codeword damage at the queue input, and head rewrite
  task automatic test_check();
    int id;
    id = add_packet(VC_ADAPTIVE_A, 6);
    stream[VC_ADAPTIVE_A][1].damage = FLIP_ONE;
    stream[VC_ADAPTIVE_A][4].damage = FLIP_CHECK;
    id = add_packet(VC_ADAPTIVE_A, 6);
    stream[VC_ADAPTIVE_A][8].damage = FLIP_TWO;
    packet_expect[id] = 2;
    id = add_packet(VC_ADAPTIVE_B, 6);
    stream[VC_ADAPTIVE_B][3].damage = WRONG_PORT;
    packet_expect[id] = 3;
    id = add_packet(VC_ESCAPE, 6);
    stream[VC_ESCAPE][2].damage = SKIP_INDEX;
    stream[VC_ESCAPE][4].damage = FLIP_ONE;
    packet_expect[id] = 2;
    id = add_packet(VC_CONTROL, 4);
    stream[VC_CONTROL][0].damage = FLIP_TWO;
    packet_expect[id] = 0;
    packet_done[id] = 1;
    id = add_packet(VC_CONTROL, 3);
    stream[VC_CONTROL][5].damage = FLIP_ONE;
    for (int n = 0; n < 40; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(1, 6)));
    settle(cycle + 20000);
    if (corrected_events != 4)
      fail($sformatf("%0d corrections counted, expected 4", corrected_events));
    if (xbar_error_events != 4)
      fail($sformatf("%0d crossbar errors counted, expected 4", xbar_error_events));
    begin
      int ended;
      ended = 0;
      for (int k = 0; k < packet_count; k++) if (packet_expect[k] > 0) ended++;
      if (leave_events != ended)
        fail($sformatf("%0d leave events, expected %0d", leave_events, ended));
    end

    // Leaves of epoch 1, from the heads as rewritten by the model
    begin
      int ended_epoch;
      ended_epoch = 0;
      for (int k = 0; k < packet_count; k++) begin
        logic [63:0] head;
        head = rewrite_head(packet_head[k], packet_rewrite[k]);
        if (packet_expect[k] > 0 && head[FLIT_W-2]) ended_epoch++;
      end
      if (leave_epoch_events != ended_epoch)
        fail($sformatf("%0d epoch 1 leave events, expected %0d", leave_epoch_events,
                       ended_epoch));
    end
  endtask

  // Damaged words queued behind a held transmitter, counted once each
  task automatic test_check_held();
    int id;
    allow_stalls = 0;
    hold_tx      = 1;
    id = add_packet(VC_ADAPTIVE_A, 6);
    stream[VC_ADAPTIVE_A][2].damage = FLIP_ONE;
    stream[VC_ADAPTIVE_A][4].damage = FLIP_CHECK;
    id = add_packet(VC_ESCAPE, 4);
    stream[VC_ESCAPE][1].damage = FLIP_ONE;
    stream[VC_ESCAPE][2].damage = FLIP_TWO;
    packet_expect[id] = 2;
    id = add_packet(VC_CONTROL, 4);
    stream[VC_CONTROL][1].damage = FLIP_CHECK;
    repeat (30) step();
    if (dut.fifo_count < 4 || dut.lane_count < 1)
      fail($sformatf("queues hold %0d and %0d words behind the held transmitter",
                     dut.fifo_count, dut.lane_count));
    if (corrected_events == 0) fail("no correction counted at the queue input");

    hold_tx = 0;
    settle(cycle + 20000);
    if (corrected_events != 4)
      fail($sformatf("%0d corrections counted, expected 4", corrected_events));
    if (xbar_error_events != 1)
      fail($sformatf("%0d crossbar errors counted, expected 1", xbar_error_events));
  endtask

  // A VC0 flit never waits behind a full bulk FIFO
  task automatic test_lane();
    int control;
    allow_stalls = 0;
    ready_rate   = 0;
    for (int n = 0; n < 12; n++) void'(add_packet(VC_ADAPTIVE_A, 1));
    repeat (20) step();
    if (dut.fifo_count < 6) fail($sformatf("bulk FIFO holds only %0d", dut.fifo_count));
    control = add_packet(VC_CONTROL, 1);
    repeat (4) step();
    ready_rate = 100;
    step();
    if (last_tx_packet != control) begin
      fail($sformatf("packet %0d left before the VC0 packet", last_tx_packet));
    end

    // Bypass: a VC0 flit arriving while the FIFO is backed up leaves at once
    ready_rate = 0;
    for (int n = 0; n < 12; n++) void'(add_packet(VC_ADAPTIVE_B, 1));
    repeat (20) step();
    ready_rate = 100;
    control = add_packet(VC_CONTROL, 1);
    begin
      int guard;
      guard = 0;
      while (!last_in_control && guard < 50) begin
        step();
        guard++;
      end
      if (!last_in_control) fail("VC0 flit never arrived");
      else if (last_tx_packet != control || dut.fifo_count == 0) begin
        fail("VC0 flit did not bypass the backed-up FIFO");
      end
    end
    settle(cycle + 5000);
  endtask

  // VC0 packets of 1 to 8 flits wait upstream without a break, the peer
  // takes every flit at once, and the link sends its control words between
  // them. Every cycle free of a control word must carry a flit, so a head
  // follows the tail before it with only control words between.
  task automatic test_vc0_stream();
    localparam int unsigned WARM_UP = 300;
    localparam int unsigned MEASURE = 4000;
    allow_stalls = 0;
    ready_rate   = 100;
    credit_rate  = 100;
    link_words   = 1;

    // Pick and grant to queue as in the build
    pick_stage = 1;
    for (int k = FLIGHT; k < OUTQ_IN_FLIGHT - 2; k++) begin
      flight.push_back('{packet: 0, index: 0, kind: KIND_NULL, damage: CLEAN, spend: 0,
                       parked: 0});
      flight_valid.push_back(0);
    end
    for (int n = 0; n < 1200; n++) void'(add_packet(VC_CONTROL, $urandom_range(1, 8)));
    repeat (WARM_UP) step();
    measuring = 1;
    repeat (MEASURE) step();
    measuring = 0;
    if (stream[VC_CONTROL].size() == 0) fail("set-up: the VC0 stream ran dry");
    $display("outq_vc0_stream: control word runs of 1 to %0d words: %0d %0d %0d %0d", CONTROL_RUN,
             control_runs[0], control_runs[1], control_runs[2], control_runs[3]);
    $display("FIGURE outq_vc0_stream %0d of %0d handovers idle, %0d idle of %0d free cycles",
             idle_handovers, handovers, idle_cycles, free_cycles);
    $display("FIGURE outq_vc0_stream busy %0.3f of %0d cycles",
             real'(free_cycles - idle_cycles) / real'(MEASURE), MEASURE);
    if (control_runs[CONTROL_RUN-1] == 0) fail("set-up: no run of the longest length");
    if (idle_cycles != 0)
      fail($sformatf(
           "%0d free link cycles without a flit, %0d of %0d handovers idle",
           idle_cycles,
           idle_handovers,
           handovers
           ));
    link_words = 0;
    pick_stage = 0;
    settle(cycle + 40000);
  endtask

  // Two VCs race for the last slots of the shared pool with no credit back.
  // The rule must never be broken, and the pool must still fill completely.
  task automatic test_pool();
    int held;
    allow_stalls = 0;
    ready_rate   = 100;
    credit_rate  = 0;
    for (int n = 0; n < 300; n++) begin
      void'(add_packet(VC_ADAPTIVE_A, 1));
      void'(add_packet(VC_ADAPTIVE_B, 1));
    end
    repeat (1500) step();
    held = down_count[VC_ADAPTIVE_A] + down_count[VC_ADAPTIVE_B];
    $display("outq_pool: VC2 holds %0d, VC3 holds %0d downstream", down_count[VC_ADAPTIVE_A],
             down_count[VC_ADAPTIVE_B]);
    if (held != 2 * VC_RESERVED + SHARED_POOL) begin
      fail($sformatf("downstream holds %0d flits, expected %0d", held, 2 * VC_RESERVED + SHARED_POOL
           ));
    end
    settle(cycle + 20000);
  endtask

  // Large build: credits parked at the assigner stay counted across a mirror
  // reload, however many there are, and a credit handed back unused is
  // returned. The downstream model fails any flit beyond the credit rule,
  // and the port must still fill exactly.
  task automatic test_reload_parked();
    localparam int unsigned PARK = 18;
    localparam int unsigned GIVE = 4;
    int held;
    allow_stalls = 0;
    ready_rate   = 100;
    credit_rate  = 0;
    for (int n = 0; n < 40; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(1, 8)));
    park_left[VC_ADAPTIVE_A] = PARK;
    repeat (400) step();
    if (parked[VC_ADAPTIVE_A] != PARK) fail("set-up: credits not parked");
    $display("outq_reload_parked: %0d credits parked, pending count %0d", parked[VC_ADAPTIVE_A],
             dut.mirror_q.pending[VC_ADAPTIVE_A]);

    // Peer restart with its buffer held, as in the credit test
    granting = 0;
    repeat (FLIGHT + 1) step();
    quiet       = 1;
    mirror.load = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) mirror.count[v] = HELD_W'(down_count[v]);
    step();
    granting   = 1;
    use_parked = 1;

    // Some parked credits handed back, the rest used by VC2 flits, then
    // every VC pressed against the rule with no credit returned
    give_left[VC_ADAPTIVE_A] = GIVE;
    repeat (20) step();
    for (int n = 0; n < 600; n++) void'(add_packet($urandom_range(0, 3), 1));
    repeat (3000) step();
    held = 0;
    for (int v = 0; v < NUM_VCS; v++) held += down_count[v];
    $display("outq_reload_parked: downstream holds %0d %0d %0d %0d", down_count[0], down_count[1],
             down_count[2], down_count[3]);
    if (parked[VC_ADAPTIVE_A] != 0) fail($sformatf("%0d parked credits never used",
                                                   parked[VC_ADAPTIVE_A]));
    if (held != NUM_VCS * VC_RESERVED + SHARED_POOL)
      fail($sformatf("downstream holds %0d flits, expected %0d", held,
                     NUM_VCS * VC_RESERVED + SHARED_POOL));
    settle(cycle + 20000);
  endtask

  // A dead port drops what it holds and counts each head it drops, takes no
  // flit on a credit and passes only a free error end mark. Packets still
  // waiting when the link is up again are sent whole on credits.
  task automatic test_dead();
    int          long_id;
    int          ids      [$];
    int unsigned expected;
    int unsigned granted;

    credit_rate = 100;
    ready_rate  = 100;
    long_id = add_packet(VC_ESCAPE, 32);
    repeat (6) step();
    if (packet_received[long_id] == 0) fail("set-up: the long packet did not start");

    // Link stalled before the death decision, so the queue fills
    ready_rate = 0;
    for (int n = 0; n < 16; n++) ids.push_back(add_packet($urandom_range(0, 3), $urandom_range(2, 12)));
    repeat (60) step();
    if (&dut.queue_empty) fail("set-up: nothing queued at the death");

    dead = 1'b1;
    live = 1'b0;
    dead_head_count = 0;
    repeat (2) step();
    if (!credit.dead) fail("dead not reported");
    expected = 0;
    foreach (ids[k]) begin
      if (packet_granted[ids[k]] > 0) begin
        expected++;
        packet_expect[ids[k]] = 0;
        packet_done[ids[k]]   = 1;
      end
    end
    granted = packet_granted[long_id];
    foreach (ids[k]) granted += packet_granted[ids[k]];

    // The timer cuts the long packet at its input
    packet_expect[long_id] = packet_received[long_id];
    packet_done[long_id]   = 1;
    while (stream[VC_ESCAPE].size() > 0 && stream[VC_ESCAPE][0].packet == long_id)
      void'(stream[VC_ESCAPE].pop_front());
    stream[VC_ESCAPE].push_front('{packet: long_id, index: packet_granted[long_id],
                                 kind: KIND_ERROR, damage: CLEAN, spend: 0, parked: 0});
    ready_rate = 100;
    repeat (300) step();
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int k = 0; k < stream[v].size(); k++) begin
        if (stream[v][k].kind == KIND_ERROR) fail("error end mark not taken by the dead port");
      end
    end
    begin
      int unsigned now;
      now = packet_granted[long_id];
      foreach (ids[k]) now += packet_granted[ids[k]];
      if (now != granted) fail($sformatf("dead port took %0d flits", now - granted));
    end
    if (!(&dut.queue_empty)) fail("dead port kept flits queued");
    if (dead_head_count != expected)
      fail($sformatf("%0d heads counted, %0d heads were queued at the death", dead_head_count,
                     expected));
    $display("FIGURE outq_dead_heads_dropped %0d", dead_head_count);

    // Link up again: the peer closed the long packet
    dead = 1'b0;
    live = 1'b1;
    down_open[VC_ESCAPE] = -1;
    foreach (ids[k]) begin
      if (packet_granted[ids[k]] > 0) continue;
      packet_expect[ids[k]] = packet_length[ids[k]];
    end
    settle(cycle + 20000);
    if (dead_head_count != expected) fail("heads counted after the link was up");
  endtask

  // The timer cuts a packet at its input while its port is dead, and its
  // error end mark is granted without a credit in the last dead cycle. It
  // arrives once the port is live again and is dropped as the rest of a
  // packet open at the death. Nothing was spent for it, so nothing may be
  // refunded, and the mirror must still equal the flits held downstream.
  task automatic test_dead_race();
    int long_id;

    credit_rate = 0;
    ready_rate  = 100;
    long_id = add_packet(VC_ESCAPE, 32);
    repeat (8) step();
    granting = 0;
    repeat (FLIGHT + 20) step();
    if (down_count[VC_ESCAPE] == 0) fail("set-up: the long packet did not start");

    dead = 1'b1;
    live = 1'b0;
    repeat (20) step();
    if (!credit.dead) fail("dead not reported");

    packet_expect[long_id] = packet_received[long_id];
    packet_done[long_id]   = 1;
    stream[VC_ESCAPE].delete();
    stream[VC_ESCAPE].push_back('{packet: long_id, index: packet_granted[long_id],
                                kind: KIND_ERROR, damage: CLEAN, spend: 0, parked: 0});

    // Grant at the next falling edge, then bring the port back before the
    // flit lands in the queue
    granting = 1;
    @(negedge clk);
    #1;
    if (stream[VC_ESCAPE].size() != 0) fail("set-up: the end mark was not granted while dead");
    dead = 1'b0;
    live = 1'b1;
    repeat (FLIGHT + 30) step();

    for (int v = 0; v < NUM_VCS; v++) begin
      if (int'(dut.mirror_q.count[v]) != down_count[v])
        fail($sformatf("VC %0d mirror %0d, downstream holds %0d", v, dut.mirror_q.count[v],
                       down_count[v]));
    end
    $display("FIGURE outq_dead_race mirror %0d, downstream %0d", dut.mirror_q.count[VC_ESCAPE],
             down_count[VC_ESCAPE]);
    down_open[VC_ESCAPE] = -1;
    settle(cycle + 20000);
  endtask

  // A port that is down or retraining without a death drops nothing and
  // counts nothing, and sends every packet whole once the link is up. A port
  // that is only disabled does the same.
  task automatic test_retrain_hold();
    credit_rate = 100;
    ready_rate  = 100;
    for (int n = 0; n < 64; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(4, 16)));
    repeat (150) step();

    live = 1'b0;
    ready_rate = 0;
    dead_head_count = 0;
    repeat (300) step();
    if (credit.dead) fail("retraining port reported dead");
    if (&dut.queue_empty) fail("set-up: nothing queued while the link was down");
    live = 1'b1;
    ready_rate = 100;
    repeat (100) step();

    enabled = 1'b0;
    live = 1'b0;
    for (int n = 0; n < 20; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(1, 8)));
    repeat (100) step();
    if (credit.dead) fail("disabled port reported dead");
    settle(cycle + 20000);
    enabled = 1'b1;
    live = 1'b1;
    for (int n = 0; n < 20; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(1, 8)));
    settle(cycle + 20000);
    if (dead_head_count != 0) fail($sformatf("%0d heads counted without a death", dead_head_count));
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after it
  task automatic test_reset();
    int fresh;
    allow_stalls = 1;
    credit_rate  = 30;
    for (int n = 0; n < 100; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(1, 16)));
    repeat (400) step();
    granting = 0;
    rst_n    = 1'b0;
    repeat (4) step();
    for (int id = 0; id < packet_count; id++) begin
      packet_expect[id] = packet_received[id];
      packet_done[id]   = 1;
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      stream[v].delete();
      down_count[v] = 0;
      down_open[v]  = -1;
    end
    foreach (flight_valid[k]) flight_valid[k] = 0;
    fresh = packet_count;
    for (int n = 0; n < 100; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(1, 16)));
    granting = 1;
    rst_n    = 1'b1;
    settle(cycle + 30000);
    for (int id = fresh; id < packet_count; id++) begin
      if (packet_received[id] != packet_length[id])
        fail($sformatf("packet %0d lost after reset", id));
    end
  endtask


  // ---------------------------------------------------------------------------
  // Upsets in voted state
  // ---------------------------------------------------------------------------

  localparam int unsigned UPSET_GROUPS = 14;

  // One bit of one copy, chosen at random
  `define HMK_FLIP_COPY(path) \
    begin \
      int unsigned copy_index; \
      int unsigned bit_index; \
      copy_index = $urandom % 3; \
      bit_index = $urandom % $bits(path.copy_q[0]); \
      path.copy_q[copy_index][bit_index] = ~path.copy_q[copy_index][bit_index]; \
    end

  // The lane depth differs between builds, so each lane slot has its own
  // flipper, started by slot number
  int unsigned lane_flip_slot;
  event        lane_flip;

  for (genvar i = 0; i < OUTQ_LANE_DEPTH; i++) begin : g_lane_flip
    always @(lane_flip) begin
      if (lane_flip_slot == i) `HMK_FLIP_COPY(dut.u_lane.g_tag[i].u_tag)
    end
  end

  task automatic flip_group(input int unsigned group);
    case (group)
      0:  `HMK_FLIP_COPY(dut.g_source[0].u_fix)
      1:  `HMK_FLIP_COPY(dut.g_source[1].u_fix)
      2:  `HMK_FLIP_COPY(dut.u_lane.u_pointer)
      3:  `HMK_FLIP_COPY(dut.u_fifo.u_pointer)
      4: begin
        lane_flip_slot = $urandom % OUTQ_LANE_DEPTH;
        ->lane_flip;
      end
      5: begin
        case ($urandom % 8)
          0: `HMK_FLIP_COPY(dut.u_fifo.g_tag[0].u_tag)
          1: `HMK_FLIP_COPY(dut.u_fifo.g_tag[1].u_tag)
          2: `HMK_FLIP_COPY(dut.u_fifo.g_tag[2].u_tag)
          3: `HMK_FLIP_COPY(dut.u_fifo.g_tag[3].u_tag)
          4: `HMK_FLIP_COPY(dut.u_fifo.g_tag[4].u_tag)
          5: `HMK_FLIP_COPY(dut.u_fifo.g_tag[5].u_tag)
          6: `HMK_FLIP_COPY(dut.u_fifo.g_tag[6].u_tag)
          default: `HMK_FLIP_COPY(dut.u_fifo.g_tag[7].u_tag)
        endcase
      end
      6:  `HMK_FLIP_COPY(dut.u_pulse)
      7:  `HMK_FLIP_COPY(dut.u_over)
      8:  `HMK_FLIP_COPY(dut.u_available)
      9:  `HMK_FLIP_COPY(dut.u_events)
      10: `HMK_FLIP_COPY(dut.u_check_state)
      11: `HMK_FLIP_COPY(dut.u_send_state)
      12: `HMK_FLIP_COPY(dut.u_mirror)
      13: `HMK_FLIP_COPY(dut.u_backlog)
      default: ;
    endcase
  endtask

  // Random traffic with a single flipped copy every few cycles. Every flip
  // must show as exactly one repair pulse, and no flit or credit may change.
  task automatic test_upset();
    int unsigned flips[UPSET_GROUPS];
    int unsigned missed[UPSET_GROUPS];
    int unsigned group;
    allow_stalls = 1;
    credit_rate  = 60;
    ready_rate   = 80;
    for (int n = 0; n < 400; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(1, 24)));
    for (int k = 0; k < UPSET_GROUPS; k++) begin
      flips[k]  = 0;
      missed[k] = 0;
    end
    repeat (50) step();
    for (int n = 0; n < 1300; n++) begin
      int unsigned pulses_before;
      group = n % UPSET_GROUPS;
      repeat ($urandom_range(1, 6)) step();
      pulses_before = vote_pulses;
      flip_group(group);
      flips[group]++;
      step();
      if (vote_pulses != pulses_before + 1) missed[group]++;
    end
    repeat (20) step();
    settle(cycle + 60000);
    for (int k = 0; k < UPSET_GROUPS; k++) begin
      $display("outq_upset: group %0d, %0d flips, %0d without one repair pulse", k, flips[k],
               missed[k]);
      if (flips[k] == 0 || missed[k] != 0) fail($sformatf("group %0d repairs not seen", k));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Upsets in queued words
  // ---------------------------------------------------------------------------

  localparam int unsigned XBAR_WORD_W = $bits(xbar_word_t);

  int unsigned stage_singles;
  int unsigned stage_doubles;
  bit          stage_hit     [int];

  // One word of the VC0 lane (source 0) or the staging FIFO (source 1) gets
  // one or two flipped bits. The packet of a double flip ends with an error
  // end mark in place of the hit flit, or is lost whole when its head is hit.
  task automatic flip_queued(input int source, input bit two);
    int unsigned         depth;
    int unsigned         read;
    int unsigned         count;
    int unsigned         slot;
    logic [XBAR_WORD_W-1:0] word;
    logic [XBAR_WORD_W-1:0] mask;
    logic [7:0]          tag;
    int unsigned         tag_w;
    xbar_word_t          view;
    int                  id;
    int                  first;
    int                  second;
    depth = (source == 0) ? OUTQ_LANE_DEPTH : 8;
    read  = (source == 0) ? int'(dut.u_lane.pointer_q.read) : int'(dut.u_fifo.pointer_q.read);
    count = (source == 0) ? int'(dut.u_lane.pointer_q.count) : int'(dut.u_fifo.pointer_q.count);
    if (count == 0) return;
    slot = (read + $urandom_range(0, count - 1)) % depth;
    word = (source == 0) ? dut.u_lane.word_q[slot] : dut.u_fifo.word_q[slot];
    tag  = (source == 0) ? 8'(dut.u_lane.tag_q[slot]) : 8'(dut.u_fifo.tag_q[slot]);
    tag_w = $bits(dut.u_fifo.tag_q[0]);
    view = xbar_word_t'(word);
    id   = int'(view.flit.flit.data[31:16]);
    // The convert and drop marks lead the tag
    if (tag[tag_w-1] || tag[tag_w-2] || stage_hit.exists(id)) return;
    stage_hit[id] = 1;
    first  = $urandom_range(0, XBAR_WORD_W - 1);
    second = (first + $urandom_range(1, XBAR_WORD_W - 1)) % XBAR_WORD_W;
    mask   = '0;
    mask[first] = 1'b1;
    if (two) begin
      mask[second] = 1'b1;
      stage_doubles++;
      packet_expect[id] = int'(view.flit.index);
      if (view.flit.index == '0) packet_done[id] = 1;
    end else begin
      stage_singles++;
    end
    if (source == 0) dut.u_lane.word_q[slot] = word ^ mask;
    else dut.u_fifo.word_q[slot] = word ^ mask;
  endtask

  // Queues filled behind a held transmitter, then words flipped in both
  task automatic test_stage_upset();
    stage_singles = 0;
    stage_doubles = 0;
    for (int round = 0; round < 80; round++) begin
      for (int n = 0; n < 10; n++) void'(add_packet($urandom_range(0, 3), $urandom_range(1, 8)));
      hold_tx = 1;
      repeat ($urandom_range(4, 14)) step();
      flip_queued(0, $urandom_range(0, 1) == 1);
      flip_queued(1, $urandom_range(0, 1) == 1);
      repeat ($urandom_range(0, 2)) step();
      hold_tx = 0;
      repeat ($urandom_range(5, 40)) step();
    end
    settle(cycle + 60000);
    $display("outq_stage_upset: %0d single and %0d double flips in queued words", stage_singles,
             stage_doubles);
    if (stage_singles < 20 || stage_doubles < 20) fail("too few queued words flipped");
    if (corrected_events != stage_singles)
      fail($sformatf("%0d corrections counted, %0d single flips", corrected_events,
                     stage_singles));
    if (xbar_error_events != stage_doubles)
      fail($sformatf("%0d errors counted, %0d double flips", xbar_error_events, stage_doubles));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "outq_credit";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors            = 0;
    cycle             = 0;
    in_reset          = 0;
    corrected_events  = 0;
    xbar_error_events = 0;
    leave_events      = 0;
    leave_epoch_events = 0;
    vote_pulses       = 0;
    dead_head_count   = 0;
    sent_flits        = 0;
    packet_count      = 0;
    credit_rate       = 100;
    ready_rate        = 100;
    stall_left        = 0;
    allow_stalls      = 0;
    granting          = 1;
    use_parked        = 0;
    live              = 1'b1;
    mirror.load       = 1'b0;
    mirror.count      = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      down_count[v] = 0;
      down_open[v]  = -1;
      park_left[v]  = 0;
      parked[v]     = 0;
      give_left[v]  = 0;
    end
    for (int k = 0; k < FLIGHT; k++) begin
      item_t none;
      none = '{packet: 0, index: 0, kind: KIND_NULL, damage: CLEAN, spend: 0, parked: 0};
      flight.push_back(none);
      flight_valid.push_back(0);
    end
    in.valid        = 1'b0;
    in.word         = '0;
    credit.spend    = 1'b0;
    credit.spend_vc = '0;
    credit.give_back = 1'b0;
    credit.give_back_vc = '0;
    tx.ready        = 1'b0;
    rx_credit.valid = 1'b0;
    rx_credit.vc    = '0;
    quiet           = 0;
    hold_tx         = 0;
    link_words      = 0;
    pick_stage      = 0;
    flag_before     = '0;
    control_left    = 0;
    since_control   = 0;
    measuring       = 0;
    handover_open   = 0;
    handover_idle   = 0;
    free_cycles     = 0;
    idle_cycles     = 0;
    handovers       = 0;
    idle_handovers  = 0;
    foreach (control_runs[k]) control_runs[k] = 0;
    rst_n           = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    running = 1;

    case (test_name)
      "outq_credit": test_credit();
      "outq_check": test_check();
      "outq_check_held": test_check_held();
      "outq_lane": test_lane();
      "outq_dead": test_dead();
      "outq_dead_race": test_dead_race();
      "outq_retrain_hold": test_retrain_hold();
      "outq_pool": test_pool();
      "outq_reset": test_reset();
      "outq_upset": test_upset();
      "outq_stage_upset": test_stage_upset();
      "outq_reload_parked": test_reload_parked();
      "outq_vc0_stream": test_vc0_stream();
      default: fail({"unknown test ", test_name});
    endcase
    for (int id = 0; id < packet_count; id++) begin
      if (!packet_done[id])
        fail($sformatf(
             "packet %0d incomplete (%0d of %0d)", id, packet_received[id], packet_length[id]));
      if (packet_received[id] != packet_expect[id]) begin
        fail($sformatf(
             "packet %0d delivered %0d flits, expected %0d",
             id,
             packet_received[id],
             packet_expect[id]
             ));
      end
    end
    $display("%s: %0d packets, %0d flits sent, %0d cycles", test_name, packet_count, sent_flits,
             cycle);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
