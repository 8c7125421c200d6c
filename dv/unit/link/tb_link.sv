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

  // ---------------------------------------------------------------------------
  // Clock, resets and watchdog
  // ---------------------------------------------------------------------------

  logic   clk = 0;
  logic   rst_n                       [SIDES];
  logic   restart                     [SIDES];
  longint cycle = 0;
  longint max_cycles = DEFAULT_CYCLES;
  string  test_name = "basic";
  int     errors = 0;
  string  first_error = "";

  always #1 clk = ~clk;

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

  logic                      tx_valid[SIDES];
  link_word_t                tx_word [SIDES];
  logic                      rx_valid[SIDES];
  link_word_t                rx_word [SIDES];
  logic         [HINT_W-1:0] hint_tx [SIDES];
  logic         [HINT_W-1:0] hint_rx [SIDES];
  link_events_t              events  [SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    assign ctrl[s].restart = restart[s];

    hmk_link u_link (
        .clk             (clk),
        .rst_n           (rst_n[s]),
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
        .events          (events[s])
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
    hmk_serializer_model u_serializer (
        .clk      (clk),
        .in_valid (tx_valid[s]),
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
  logic        [63:0] expect_queue     [SIDES] [NUM_VCS] [$];
  int unsigned        may_lose         [SIDES] [NUM_VCS];
  longint             accepted         [SIDES] [NUM_VCS];
  longint             delivered        [SIDES] [NUM_VCS];
  longint             credited         [SIDES] [NUM_VCS];
  longint             truncated        [SIDES];
  longint             delivered_total  [SIDES];
  bit                 credit_exact = 1;
  bit                 forbid_load = 0;
  int                 event_count      [SIDES] [      8];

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
      for (int e = 0; e < 8; e++) event_count[s][e] = 0;
    end
  end

  typedef struct {
    logic            reset_n;
    logic            restarting;
    logic            offer_taken;
    logic            ready;
    logic [VC_W-1:0] offer_vc;
    logic [63:0]     offer_data;
    logic            deliver;
    logic [VC_W-1:0] deliver_vc;
    logic [63:0]     deliver_data;
    logic            credit;
    logic [VC_W-1:0] credit_vc;
    logic            load;
    link_events_t    link_events;
    logic            up;
  } port_sample_t;

  bit debug = 0;
  logic last_up[SIDES];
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
      expect_queue[s][port.offer_vc].push_back(port.offer_data);
      accepted[s][port.offer_vc]++;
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
        end
      end
    end

    if (port.reset_n && port.credit) credited[s][port.credit_vc]++;

    // Nothing crosses a port held in restart or reset
    if (!port.reset_n || port.restarting) begin
      if (port.ready) fail($sformatf("side %0d accepted a flit during reset or restart", s));
      if (port.reset_n && port.deliver)
        fail($sformatf("side %0d delivered a flit during restart", s));
    end

    // Replay contents may be truncated at a mirror restart
    if (port.reset_n && port.load) begin
      if (forbid_load)
        fail($sformatf("side %0d restarted its mirror although both sides kept state", s));
      allow_loss(s);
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
      port.deliver = rx_flit[s].valid;
      port.deliver_vc = rx_flit[s].vc;
      port.deliver_data = rx_flit[s].flit.data;
      port.credit = rx_credit[s].valid;
      port.credit_vc = rx_credit[s].vc;
      port.load = mirror[s].load;
      port.link_events = events[s];
      port.up = ctrl[s].link_up;
      observe(s, port);
    end
  end

  // Credits plus buffered plus in flight, per VC and direction
  function automatic void check_credits();
    for (int d = 0; d < SIDES; d++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        longint in_flight;
        longint owed;
        longint total;
        in_flight = accepted[d][v] - delivered[d][v];
        owed = longint'(`PICK(1 - d, u_sink.returned[v])) - credited[d][v];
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
    if (credit_exact && rst_n[0] && rst_n[1]) check_credits();
  end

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
      rst_n[s]   = 0;
      restart[s] = 0;
      hint_tx[s] = HINT_W'(s + 5);
      `SET(s, u_serializer.latency, latency)
    end
    wait_cycles(8);
    for (int s = 0; s < SIDES; s++) rst_n[s] = 1;
    run_test(test_name);
    finish_test();
  end

endmodule
