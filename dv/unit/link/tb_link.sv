// =============================================================================
// tb_link.sv
// Two hmk_link instances back to back
// =============================================================================

`timescale 1ns / 1ps

module tb_link;
  import hmk_pkg::*;
  import hmk_link_bfm_pkg::*;

  localparam int SIDES = 2;
  localparam int DEFAULT_CYCLES = 200000;
  localparam int DRAIN_CYCLES = 40000;
  localparam int LATENCY_FULL_RATE = 42;

  // Serializer latency each way to replay round trip in cycles
  function automatic int replay_round_trip(int latency);
    return 2 * latency + 11;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, resets and watchdog
  // ---------------------------------------------------------------------------

  logic   clk = 0;
  logic   rst_next_n                  [SIDES];
  logic   restart_next                [SIDES];
  logic   rst_n                       [SIDES] = '{default: 1'b0};
  logic   restart                     [SIDES] = '{default: 1'b0};
  logic   resolve_write               [SIDES];
  logic   resolve_known               [SIDES];
  logic   [hmk_pkg::SEQ_W-1:0] resolve_expected[SIDES];
  logic   [hmk_pkg::WINDOW_GEN_W-1:0] resolve_generation[SIDES];
  longint cycle = 0;
  longint max_cycles = DEFAULT_CYCLES;
  string  test_name = "basic";
  int     errors = 0;
  string  first_error = "";

  always #1 clk = ~clk;

  // The tests set the next reset and restart, which the link sees a cycle
  // later, as the fault unit and the reset leaves give them
  always @(posedge clk) begin
    rst_n   <= rst_next_n;
    restart <= restart_next;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) finish_test($sformatf("watchdog expired after %0d cycles", cycle));
  end

  // ---------------------------------------------------------------------------
  // Units and models
  // ---------------------------------------------------------------------------

  hmk_flit_if rx_flit[SIDES] ();
  hmk_credit_if return_credit[SIDES] ();
  hmk_credit_if rx_credit[SIDES] ();
  hmk_mirror_if mirror[SIDES] ();
  hmk_txq_if tx_flit[SIDES] ();
  hmk_port_ctrl_if ctrl[SIDES] ();

  logic                                   tx_valid    [SIDES];
  link_word_t                             tx_word     [SIDES];
  logic                                   rx_valid    [SIDES];
  link_word_t                             rx_word     [SIDES];
  logic         [ HINT_W-1:0]             hint_tx     [SIDES];
  logic         [ HINT_W-1:0]             hint_rx     [SIDES];
  link_events_t                           events      [SIDES];
  logic         [  SEQ_W-1:0]             unknown     [SIDES];
  logic         [  SEQ_W-1:0]             rx_expected [SIDES];
  logic                                   repaired    [SIDES];
  logic                                   rx_kept     [SIDES];
  logic         [WINDOW_GEN_W-1:0]        generation  [SIDES];

  // Interface members by variable index
  logic                                   link_up     [SIDES];
  logic                                   mirror_load [SIDES];
  logic         [NUM_VCS-1:0][HELD_W-1:0] mirror_count[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    assign ctrl[s].restart = restart[s];
    assign ctrl[s].restart_next = restart_next[s];
    assign ctrl[s].settle_death = 1'b0;
    assign ctrl[s].resolve_write = resolve_write[s];
    assign ctrl[s].resolve_known = resolve_known[s];
    assign ctrl[s].resolve_expected = resolve_expected[s];
    assign ctrl[s].resolve_generation = resolve_generation[s];
    assign link_up[s]      = ctrl[s].link_up;
    assign mirror_load[s]  = mirror[s].load;
    assign mirror_count[s] = mirror[s].count;

    hmk_link u_link (
        .clk             (clk),
        .rst_n           (rst_n[s]),
        .rst_next_n      (rst_next_n[s]),
        .rx_valid        (rx_valid[s]),
        .rx_word         (rx_word[s]),
        .tx_valid        (tx_valid[s]),
        .tx_word         (tx_word[s]),
        .rx_flit         (rx_flit[s]),
        .return_credit   (return_credit[s]),
        .rx_credit       (rx_credit[s]),
        .mirror          (mirror[s]),
        .tx_flit         (tx_flit[s]),
        .ctrl            (ctrl[s]),
        .heartbeat_period(DEFAULT_HEARTBEAT_PERIOD),
        .hint_tx         (hint_tx[s]),
        .hint_rx         (hint_rx[s]),
        .events          (events[s]),
        .replay_unknown  (unknown[s]),
        .rx_expected_number(rx_expected[s]),
        .rx_kept         (rx_kept[s]),
        .window_generation(generation[s]),
        .vote_corrected  (repaired[s])
    );

    hmk_flit_source #(
        .SIDE(s)
    ) u_source (
        .clk      (clk),
        .rst_n    (rst_n[s]),
        .tx       (tx_flit[s]),
        .rx_credit(rx_credit[s]),
        .mirror   (mirror[s])
    );

    hmk_flit_sink #(
        .SIDE(s)
    ) u_sink (
        .clk   (clk),
        .rst_n (rst_n[s]),
        .in    (rx_flit[s]),
        .credit(return_credit[s]),
        .ctrl  (ctrl[s])
    );

    // Serializer from this side to the other one
    // The serializer takes no word before the first edge, when the
    // transmit register still holds its power-up value
    hmk_serializer_model u_serializer (
        .clk      (clk),
        .in_valid (tx_valid[s] && (cycle != 0)),
        .in_word  (tx_word[s]),
        .out_valid(rx_valid[1-s]),
        .out_word (rx_word[1-s])
    );
  end

  // Generate blocks take constant indices only
  `define PICK(s, path) ((s) == 0 ? g_side[0].path : g_side[1].path)
  `define SET(s, path, value) if ((s) == 0) g_side[0].path = value; else g_side[1].path = value;

  task automatic ser_fault(int s, match_e match, int unsigned skip, action_e action,
                           logic [LINK_W-1:0] flip = '0, logic [7:0] seq = 8'd0);
    if (s == 0) g_side[0].u_serializer.add_fault(match, skip, action, flip, seq);
    else g_side[1].u_serializer.add_fault(match, skip, action, flip, seq);
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  // Direction d carries flits from side d to side 1-d
  logic        [63:0] expect_queue      [SIDES] [NUM_VCS] [$];
  int unsigned        may_lose          [SIDES] [NUM_VCS];
  longint             accepted          [SIDES] [NUM_VCS];
  longint             delivered         [SIDES] [NUM_VCS];
  longint             credited          [SIDES] [NUM_VCS];
  longint             truncated         [SIDES];
  longint             delivered_total   [SIDES];
  bit                 credit_exact = 1;
  bit                 forbid_load = 0;
  int                 event_count       [SIDES] [      9];

  // Packets per sending side, numbered in order of acceptance, and the
  // acceptance order of every flit not yet delivered
  int                 packet_of         [SIDES] [NUM_VCS] [int];
  longint             order_of          [SIDES] [NUM_VCS] [int];
  int                 open_packet       [SIDES] [NUM_VCS];
  int                 packet_flits      [SIDES] [      $];
  int                 packet_delivered  [SIDES] [      $];
  bit                 packet_cut        [SIDES] [      $];
  int                 accept_packets    [SIDES] [      $];
  longint             leave_points      [SIDES] [      $];

  // Lost-state retrain bookkeeping. The check is suspended from the first
  // side leaving UP until both mirrors have been reloaded and both sides are
  // up, then runs again with the discarded flits and dropped credits removed.
  bit                 track_retrain = 0;
  bit                 retrain_open = 0;
  bit                 reloaded          [SIDES];
  bit                 put_ready         [SIDES];
  longint             put_old           [SIDES] [NUM_VCS];
  longint             flight_base       [SIDES] [NUM_VCS];
  longint             dropped_credits   [SIDES] [NUM_VCS];
  int                 down_cycles       [SIDES];
  int                 reload_checks     [SIDES];

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    errors++;
    $display("[%0d] ERROR %s", cycle, why);
  endfunction

  // Flits offered on side s before now may be lost without error
  function automatic void allow_loss(int s);
    for (int v = 0; v < NUM_VCS; v++) may_lose[s][v] = `PICK(s, u_source.number[v]);
  endfunction

  // A side that lost its state may lose its flits, and the credit sum holds
  // again only once everything has drained
  function automatic void state_lost(int s);
    allow_loss(s);
    credit_exact = 0;
  endfunction

  initial begin
    for (int s = 0; s < SIDES; s++) begin
      truncated[s] = 0;
      delivered_total[s] = 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        may_lose[s][v]  = 0;
        accepted[s][v]  = 0;
        delivered[s][v] = 0;
        credited[s][v]  = 0;
      end
      for (int e = 0; e < 9; e++) event_count[s][e] = 0;
      reloaded[s] = 0;
      put_ready[s] = 0;
      down_cycles[s] = 0;
      reload_checks[s] = 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        open_packet[s][v] = -1;
        put_old[s][v] = 0;
        flight_base[s][v] = 0;
        dropped_credits[s][v] = 0;
      end
    end
  end

  typedef struct {
    logic            reset_n;
    logic            restarting;
    logic            offer_taken;
    logic            ready;
    logic [VC_W-1:0] offer_vc;
    logic [63:0]     offer_data;
    kind_e           offer_kind;
    logic            deliver;
    logic [VC_W-1:0] deliver_vc;
    logic [63:0]     deliver_data;
    logic            credit;
    logic [VC_W-1:0] credit_vc;
    logic            load;
    link_events_t    link_events;
    logic            up;
    logic            dead;
    logic            sending;
  } port_sample_t;

  bit debug = 0;
  logic last_up[SIDES];
  logic last_dead[SIDES];
  function automatic void observe(int s, port_sample_t port);
    if (debug && (port.offer_taken || port.load || port.up != last_up[s] || port.restarting))
      $display(
          "[%0d] side %0d take %0d vc %0d n %0d load %0d up %0d restart %0d",
          cycle,
          s,
          port.offer_taken,
          port.offer_vc,
          tag_number(
              port.offer_data
          ),
          port.load,
          port.up,
          port.restarting
      );
    last_up[s] = port.up;
    // Offer accepted by the link
    if (port.reset_n && port.offer_taken) begin
      int v;
      v = int'(port.offer_vc);
      expect_queue[s][v].push_back(port.offer_data);
      accepted[s][v]++;
      if (open_packet[s][v] < 0 || port.offer_kind inside {KIND_HEAD, KIND_SINGLE}) begin
        open_packet[s][v] = packet_flits[s].size();
        packet_flits[s].push_back(0);
        packet_delivered[s].push_back(0);
        packet_cut[s].push_back(0);
      end
      packet_of[s][v][tag_number(port.offer_data)] = open_packet[s][v];
      order_of[s][v][tag_number(port.offer_data)]  = accept_packets[s].size();
      accept_packets[s].push_back(open_packet[s][v]);
      packet_flits[s][open_packet[s][v]]++;
      if (port.offer_kind == KIND_ERROR) packet_cut[s][open_packet[s][v]] = 1;
      if (port.offer_kind inside {KIND_TAIL, KIND_SINGLE, KIND_ERROR}) open_packet[s][v] = -1;
    end

    // Delivery of a flit from side 1-s
    if (port.reset_n && port.deliver) begin
      int          d;
      int          v;
      logic [63:0] data;
      d = 1 - s;
      v = int'(port.deliver_vc);
      data = port.deliver_data;
      delivered[d][v]++;
      delivered_total[d]++;
      if (data[63] != 1'(d) || data[62:61] != 2'(v)) begin
        fail($sformatf(
             "side %0d got a flit tagged side %0d VC%0d on VC%0d", s, data[63], data[62:61], v));
      end else begin
        while (expect_queue[d][v].size() != 0 && tag_number(
            expect_queue[d][v][0]
        ) < tag_number(
            data
        ) && tag_number(
            expect_queue[d][v][0]
        ) < may_lose[d][v]) begin
          void'(expect_queue[d][v].pop_front());
          truncated[d]++;
        end
        if (expect_queue[d][v].size() == 0) begin
          fail($sformatf(
               "side %0d VC%0d flit %0d delivered but not expected (repeat)", s, v, tag_number(data)
               ));
        end else if (expect_queue[d][v][0] != data) begin
          fail($sformatf(
               "side %0d VC%0d got flit %0d, expected %0d",
               s,
               v,
               tag_number(
                   data
               ),
               tag_number(
                   expect_queue[d][v][0]
               )
               ));
        end else begin
          void'(expect_queue[d][v].pop_front());
          if (packet_of[d][v].exists(tag_number(data)))
            packet_delivered[d][packet_of[d][v][tag_number(data)]]++;
          order_of[d][v].delete(tag_number(data));
        end
      end
    end

    if (port.reset_n && port.credit) credited[s][port.credit_vc]++;

    // link_dead rises only in the cycle that reports the link death
    if (port.reset_n && port.dead && !last_dead[s] && !port.link_events.link_death)
      fail($sformatf("side %0d raised link_dead without a link death", s));
    last_dead[s] = port.reset_n && port.dead;

    // Nothing crosses a port held in restart or reset
    if (!port.reset_n || port.restarting) begin
      if (port.ready) fail($sformatf("side %0d accepted a flit during reset or restart", s));
      if (port.sending) fail($sformatf("side %0d sent a word during reset or restart", s));
      if (port.reset_n && port.deliver)
        fail($sformatf("side %0d delivered a flit during restart", s));
    end

    // Replay contents may be truncated at a mirror restart
    if (port.reset_n && port.load) begin
      if (forbid_load)
        fail($sformatf("side %0d restarted its mirror although both sides kept state", s));
      allow_loss(s);
      for (int v = 0; v < NUM_VCS; v++) open_packet[s][v] = -1;
      if (track_retrain) reload_bases(s);
    end

    if (port.reset_n) begin
      if (port.link_events.crc_error) event_count[s][0]++;
      if (port.link_events.replay) event_count[s][1]++;
      if (port.link_events.link_death) event_count[s][2]++;
      if (port.link_events.retrain) event_count[s][3]++;
      if (port.link_events.replay_truncated) event_count[s][4]++;
      if (port.link_events.ecc_corrected) event_count[s][5]++;
      if (port.link_events.ecc_uncorrectable) event_count[s][6]++;
      if (port.link_events.protocol_error) event_count[s][7]++;
      if (port.link_events.replay_unresolved) event_count[s][8]++;
    end
  endfunction

  for (genvar s = 0; s < SIDES; s++) begin : g_monitor
    always @(posedge clk) begin
      port_sample_t port;
      port.reset_n = rst_n[s];
      port.restarting = restart[s];
      port.offer_taken = tx_flit[s].valid && tx_flit[s].ready;
      port.ready = tx_flit[s].ready;
      port.offer_vc = tx_flit[s].vc;
      port.offer_data = tx_flit[s].flit.data;
      port.offer_kind = tx_flit[s].flit.kind;
      port.deliver = rx_flit[s].valid;
      port.deliver_vc = rx_flit[s].vc;
      port.deliver_data = rx_flit[s].flit.data;
      port.credit = rx_credit[s].valid;
      port.credit_vc = rx_credit[s].vc;
      port.load = mirror[s].load;
      port.link_events = events[s];
      port.up = ctrl[s].link_up;
      port.dead = ctrl[s].link_dead;
      port.sending = tx_valid[s];
      // The output flops see their first reset at the first edge, so the
      // cycle before it holds their power-up values and is not checked
      if (cycle != 0) observe(s, port);
    end
  end

  // Cycles in which a flit was offered while the replay window was full
  longint window_stalls[SIDES] = '{0, 0};

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (link_up[s] && `PICK(s, u_link.u_tx.flit_valid) && !`PICK(s, u_link.u_tx.window_open))
        window_stalls[s]++;
    end
  end

  // Credits plus buffered plus in flight, per VC and direction
  function automatic void check_credits();
    for (int d = 0; d < SIDES; d++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        longint in_flight;
        longint owed;
        longint total;
        in_flight = accepted[d][v] - delivered[d][v] - flight_base[d][v];
        owed = longint'(`PICK(1 - d, u_sink.returned[v])) - credited[d][v] - dropped_credits[d][v];
        total = in_flight + `PICK(1 - d, u_sink.queue[v].size()) + owed;
        if (total != `PICK(d, u_source.count[v])) begin
          fail($sformatf(
               "credit sum side %0d VC%0d: flight %0d + buffered %0d + owed %0d != mirror %0d",
               d,
               v,
               in_flight,
               `PICK(1 - d, u_sink.queue[v].size()),
               owed,
               `PICK(d, u_source.count[v])
               ));
        end
      end
    end
  endfunction

  always @(negedge clk) begin
    if (track_retrain) follow_retrain();
    if (credit_exact && rst_n[0] && rst_n[1]) check_credits();
  end

  // ---------------------------------------------------------------------------
  // Credit monitor
  // ---------------------------------------------------------------------------

  link_word_t monitor_tx_word   [2];
  link_word_t monitor_rx_word   [2];
  int         monitor_count     [2][NUM_VCS];
  logic [1:0] monitor_in_reset;
  logic [1:0] monitor_restart;
  logic [1:0] monitor_up;
  logic [1:0] monitor_tx_valid;
  logic [1:0] monitor_rx_valid;

  for (genvar s = 0; s < SIDES; s++) begin : g_monitor_terms
    assign monitor_tx_word[s]  = tx_word[s];
    assign monitor_rx_word[s]  = rx_word[s];
    assign monitor_in_reset[s] = !rst_n[s];
    assign monitor_restart[s]  = restart[s];
    assign monitor_up[s]       = link_up[s];
    assign monitor_tx_valid[s] = tx_valid[s];
    assign monitor_rx_valid[s] = rx_valid[s];
    always_comb for (int v = 0; v < NUM_VCS; v++) monitor_count[s][v] = g_side[s].u_source.count[v];
  end

  hmk_credit_monitor #(
      .SIDE0  ("side 0"),
      .SIDE1  ("side 1"),
      .FLUSHES(2'b11)
  ) u_credit_monitor (
      .clk               (clk),
      .cycle             (longint'(cycle)),
      .enable            (1'b1),
      .in_reset          (monitor_in_reset),
      .restart           (monitor_restart),
      .tapped            (2'b11),
      .counted           (2'b11),
      .link_up           (monitor_up),
      .tx_valid          (monitor_tx_valid),
      .tx_word           (monitor_tx_word),
      .rx_valid          (monitor_rx_valid),
      .rx_word           (monitor_rx_word),
      .flit_sent         ({tx_flit[1].valid && tx_flit[1].ready, tx_flit[0].valid && tx_flit[0].ready}),
      .flit_sent_vc      ({tx_flit[1].vc, tx_flit[0].vc}),
      .flit_received     ({rx_flit[1].valid, rx_flit[0].valid}),
      .flit_received_vc  ({rx_flit[1].vc, rx_flit[0].vc}),
      .credit_received   ({rx_credit[1].valid, rx_credit[0].valid}),
      .credit_received_vc({rx_credit[1].vc, rx_credit[0].vc}),
      .credit_returned   ({return_credit[1].valid, return_credit[0].valid}),
      .credit_returned_vc({return_credit[1].vc, return_credit[0].vc}),
      .mirror_load       ({mirror[1].load, mirror[0].load}),
      .mirror_count      ({mirror[1].count, mirror[0].count}),
      .buffered          ({ctrl[1].held, ctrl[0].held}),
      .count             (monitor_count)
  );

  // ---------------------------------------------------------------------------
  // Lost-state retrain
  // ---------------------------------------------------------------------------

  // Side s restarts its mirror for direction s. Every old flit of side s has
  // reached the peer before this point, so those not delivered are gone for
  // good. Credits that the peer put on its old words and that never arrived
  // were dropped with its replay buffer.
  // A side in training records an INIT_ACK that its peer sends while still
  // answering and loads from it. It loads again from the INIT_ACK that
  // brings it up, which the peer sends after it left UP, so the bases wait
  // for that load.
  function automatic void reload_bases(int s);
    if (!put_ready[1-s]) return;
    for (int v = 0; v < NUM_VCS; v++) begin
      flight_base[s][v] = accepted[s][v] - delivered[s][v];
      dropped_credits[s][v] = put_old[1-s][v] - credited[s][v];
    end
    if (!retrain_open)
      fail($sformatf("side %0d restarted its mirror again after the retrain had completed", s));
    reloaded[s] = 1;
  endfunction

  function automatic void follow_retrain();
    for (int s = 0; s < SIDES; s++) begin
      down_cycles[s] = link_up[s] ? 0 : down_cycles[s] + 1;

      // Leaving UP: the check waits for the retrain to finish
      if (down_cycles[s] == 1) begin
        leave_points[s].push_back(accept_packets[s].size());
        retrain_open = 1;
        credit_exact = 0;
        reloaded[0]  = 0;
        reloaded[1]  = 0;
      end

      // The old stream has left the transmit register by now
      if (down_cycles[s] == 4) begin
        for (int v = 0; v < NUM_VCS; v++) put_old[s][v] = `PICK(s, u_serializer.credits_put[v]);
        `SET(s, u_serializer.stream_known, 0)
        put_ready[s] = 1;
      end

      // Reload value: peer buffer plus its pending credits
      if (mirror_load[s] && put_ready[1-s]) begin
        reload_checks[s]++;
        for (int v = 0; v < NUM_VCS; v++) begin
          longint held;
          held = longint'(
          `PICK(1 - s, u_sink.queue[v].size())
          ) + longint'(
          `PICK(1 - s, u_sink.returned[v])
          ) - put_old[1-s][v];
          if (longint'(mirror_count[s][v]) != held) begin
            fail($sformatf(
                 "side %0d VC%0d mirror reloaded with %0d, peer holds %0d",
                 s,
                 v,
                 mirror_count[s][v],
                 held
                 ));
          end
        end
      end
    end

    if (retrain_open && reloaded[0] && reloaded[1] && link_up[0] && link_up[1]) begin
      retrain_open = 0;
      credit_exact = 1;
    end
  endfunction

  // Each packet of side s whose head never arrived must be counted by side s,
  // as truncated when the peer kept its expected number and as unresolved
  // when it did not, unless side s ended it with an error end mark itself. A packet whose head arrived and the rest did not is open
  // at the peer, whose input buffer closes and counts it. Every lost flit must
  // have been in the replay window when side s left UP.
  task automatic check_truncation(int s, bit peer_kept = 1);
    int headless = 0;
    int partial = 0;
    int bound = 0;
    int counted;
    for (int p = 0; p < packet_flits[s].size(); p++) begin
      if (packet_delivered[s][p] > packet_flits[s][p])
        fail($sformatf("side %0d packet %0d delivered more flits than sent", s, p));
      if (packet_delivered[s][p] == 0 && !packet_cut[s][p]) headless++;
      else if (packet_delivered[s][p] < packet_flits[s][p]) partial++;
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      foreach (order_of[s][v][number]) begin
        bit inside_window = 0;
        foreach (leave_points[s][k]) begin
          if (order_of[s][v][number] < leave_points[s][k]
              && order_of[s][v][number] + REPLAY_DEPTH >= leave_points[s][k])
            inside_window = 1;
        end
        if (!inside_window && number < int'(may_lose[s][v])) begin
          fail($sformatf("side %0d VC%0d flit %0d lost outside the replay window", s, v, number));
          break;
        end
      end
    end
    foreach (leave_points[s][k]) begin
      int seen[int];
      for (longint n = leave_points[s][k] - REPLAY_DEPTH; n < leave_points[s][k]; n++) begin
        if (n >= 0) seen[accept_packets[s][n]] = 1;
      end
      bound += seen.num();
    end
    counted = peer_kept ? event_count[s][4] : event_count[s][8];
    $display(
        "side %0d: %0d packets sent, %0d lost whole, %0d cut open at the peer, %0d counted truncated, %0d unresolved, at most %0d in the replay buffer",
        s, packet_flits[s].size(), headless, partial, event_count[s][4], event_count[s][8], bound);
    if (peer_kept && counted != headless)
      fail($sformatf("side %0d: %0d packets lost whole, %0d counted truncated", s, headless,
                     counted));
    if (!peer_kept && counted < headless)
      fail($sformatf("side %0d: %0d packets lost whole, only %0d counted unresolved", s,
                     headless, counted));
    if (!peer_kept && event_count[s][4] != 0)
      fail($sformatf("side %0d counted %0d truncated although its peer lost its expected number",
                     s, event_count[s][4]));
    if (peer_kept && event_count[s][8] != 0)
      fail($sformatf("side %0d counted %0d unresolved although its peer kept its expected number",
                     s, event_count[s][8]));
    if (counted > bound)
      fail($sformatf("side %0d counted %0d packets, the replay buffer held at most %0d", s,
                     counted, bound));
  endtask

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  task automatic finish_test(string why = "");
    for (int s = 0; s < SIDES; s++) begin
      if (`PICK(s, u_source.errors) != 0)
        fail($sformatf("source %0d: %s", s, `PICK(s, u_source.first_error)));
      if (`PICK(s, u_sink.errors) != 0)
        fail($sformatf("sink %0d: %s", s, `PICK(s, u_sink.first_error)));
    end
    if (why != "") fail(why);
    for (int s = 0; s < SIDES; s++) begin
      $display(
          "side %0d: delivered %0d truncated %0d crc_error %0d replay %0d death %0d retrain %0d truncate %0d protocol %0d",
          s, delivered_total[s], truncated[s], event_count[s][0], event_count[s][1],
          event_count[s][2], event_count[s][3], event_count[s][4], event_count[s][7]);
    end
    if (errors == 0) $display("TEST PASSED link_%s", test_name);
    else begin
      $display("TEST FAILED link_%s: %s", test_name, first_error);
      $fatal(1);
    end
    $finish;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_up(int limit = 4000);
    int waited = 0;
    while (!(ctrl[0].link_up && ctrl[1].link_up)) begin
      @(negedge clk);
      if (++waited > limit) begin
        fail("link did not come up");
        finish_test();
      end
    end
  endtask

  task automatic traffic(bit on, int rate = 100);
    for (int s = 0; s < SIDES; s++) begin
      `SET(s, u_source.enable, on)
      `SET(s, u_source.rate_percent, rate)
    end
  endtask

  // Stop sources, let everything drain, then check nothing is missing
  task automatic drain_and_check();
    int waited = 0;
    bit quiet;
    traffic(0);
    for (int s = 0; s < SIDES; s++) begin
      `SET(s, u_sink.stall, '0)
      `SET(s, u_sink.drain_percent, 100)
      `SET(s, u_serializer.bit_error_rate, 0.0)
      `SET(s, u_serializer.drop_rate, 0.0)
      `SET(s, u_serializer.insert_rate, 0.0)
      `SET(s, u_serializer.cut, 0)
    end
    do begin
      @(negedge clk);
      quiet = ctrl[0].link_up && ctrl[1].link_up;
      for (int s = 0; s < SIDES; s++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (`PICK(s, u_source.count[v]) != 0) quiet = 0;
          if (`PICK(s, u_sink.queue[v].size()) != 0) quiet = 0;
          foreach (expect_queue[s][v][k]) begin
            if (tag_number(expect_queue[s][v][k]) >= may_lose[s][v]) quiet = 0;
          end
        end
      end
    end while (!quiet &&
    ++waited
    < DRAIN_CYCLES);
    wait_cycles(200);
    for (int s = 0; s < SIDES; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (`PICK(s, u_source.count[v]) != 0) begin
          fail($sformatf(
               "side %0d VC%0d: %0d credits never came back", s, v, `PICK(s, u_source.count[v])));
        end
        foreach (expect_queue[s][v][k]) begin
          if (tag_number(expect_queue[s][v][k]) >= may_lose[s][v]) begin
            fail($sformatf(
                 "side %0d VC%0d flit %0d never delivered", s, v, tag_number(expect_queue[s][v][k])
                 ));
            break;
          end
        end
      end
    end
    if (!(ctrl[0].link_up && ctrl[1].link_up)) fail("link not up at the end");
  endtask

  task automatic expect_detected(int s, string what);
    if (event_count[s][0] == 0) fail($sformatf("%s: side %0d counted no CRC error", what, s));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  `include "tb_link_drop_bound.svh"
  `include "tb_link_death_gap.svh"
  `include "tb_link_tests.svh"

  initial begin
    int seed;
    int latency;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_CYCLES;
    if (!$value$plusargs("latency=%d", latency)) latency = 4;
    void'($urandom(seed));
    debug = $test$plusargs("debug");
    for (int s = 0; s < SIDES; s++) begin
      rst_next_n[s]   = 0;
      restart_next[s] = 0;
      resolve_write[s] = 0;
      resolve_known[s] = 0;
      resolve_expected[s] = '0;
      resolve_generation[s] = '0;
      hint_tx[s] = HINT_W'(s + 5);
      `SET(s, u_serializer.latency, latency)
    end
    wait_cycles(8);
    for (int s = 0; s < SIDES; s++) rst_next_n[s] = 1;
    run_test(test_name);
    finish_test();
  end

endmodule
