// =============================================================================
// hmk_switch_tb.sv
// Switch core and output queues against packet and buffer models
// =============================================================================

module hmk_switch_tb;
  import hmk_pkg::*;
  import hmk_switch_tb_pkg::*;

  localparam int unsigned NP = NUM_PORTS;
  localparam int unsigned MAX_PACKETS = 8192;
  localparam int unsigned ROUTE_DELAY = 2;
  localparam int unsigned LATENCY_LIMIT = 4000;
  localparam int unsigned WATCHDOG = 200000;

  typedef struct {
    int    packet;
    int    index;
    kind_e kind;
  } queued_t;

  typedef enum int {
    ROUTE_NONE,
    ROUTE_WAIT,
    ROUTE_VALID,
    ROUTE_ACKED,
    ROUTE_OFF
  } route_phase_e;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  hmk_front_if front[NP] ();
  hmk_route_if route[NP] ();
  hmk_outcredit_if credit[NP] ();
  hmk_xbar_if xbar[NP] ();
  hmk_credit_if rx_credit[NP] ();
  hmk_mirror_if mirror[NP] ();
  hmk_txq_if tx[NP] ();
  hmk_cfg_if cfg ();

  logic         [NP-1:0][ESTIMATE_W-1:0] estimate;
  logic         [NP-1:0][    HINT_W-1:0] hint;
  outq_events_t [NP-1:0]                 events;

  logic          switch_corrected;
  logic [NP-1:0] outq_corrected;

  // The large-build core runs only the tests that read no internal signal
  // of the small one
`ifdef HMK_LARGE
  hmk_switch_large u_switch (
      .clk           (clk),
      .rst_n         (rst_n),
      .front         (front),
      .route         (route),
      .credit        (credit),
      .out           (xbar),
      .cfg           (cfg),
      .vote_corrected(switch_corrected)
  );
`else
  hmk_switch u_switch (
      .clk           (clk),
      .rst_n         (rst_n),
      .front         (front),
      .route         (route),
      .credit        (credit),
      .out           (xbar),
      .cfg           (cfg),
      .vote_corrected(switch_corrected)
  );
`endif

  for (genvar p = 0; p < NP; p++) begin : g_outq
    hmk_outq #(
        .PORT      (p),
        .LANE_DEPTH(OUTQ_LANE_DEPTH),
        .IN_FLIGHT (OUTQ_IN_FLIGHT)
    ) u_outq (
        .clk           (clk),
        .rst_n         (rst_n),
        .in            (xbar[p]),
        .credit        (credit[p]),
        .rx_credit     (rx_credit[p]),
        .mirror        (mirror[p]),
        .tx            (tx[p]),
        .cfg           (cfg),
        .estimate      (estimate[p]),
        .hint          (hint[p]),
        .port_dead     (!live[p] && !keep_committed),
        .events        (events[p]),
        .vote_corrected(outq_corrected[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Interface connections
  // ---------------------------------------------------------------------------

  logic       [NP-1:0][NUM_VCS-1:0]              front_valid;
  logic       [NP-1:0][NUM_VCS-1:0]              front_next_valid;
  flit_word_t [NP-1:0][NUM_VCS-1:0]              front_word;
  logic       [NP-1:0][NUM_VCS-1:0][INDEX_W-1:0] front_index;
  logic       [NP-1:0][NUM_VCS-1:0]              front_abort;
  logic       [NP-1:0]                           pop;
  logic       [NP-1:0][   VC_W-1:0]              pop_vc;
  logic       [NP-1:0][NUM_VCS-1:0]              route_valid;
  logic       [NP-1:0][NUM_VCS-1:0][ PORT_W-1:0] route_port;
  logic       [NP-1:0][NUM_VCS-1:0][NUM_VCS-1:0] route_mask;
  rewrite_t   [NP-1:0][NUM_VCS-1:0]              route_rewrite;
  logic       [NP-1:0][NUM_VCS-1:0]              route_ack;
  logic       [NP-1:0][NUM_VCS-1:0]              available;
  logic       [NP-1:0]                           spend;
  logic       [NP-1:0][   VC_W-1:0]              spend_vc;
  logic       [NP-1:0]                           tx_valid;
  logic       [NP-1:0]                           tx_ready;
  logic       [NP-1:0][   VC_W-1:0]              tx_vc;
  flit_t      [NP-1:0]                           tx_flit;
  logic       [NP-1:0]                           credit_valid;
  logic       [NP-1:0][   VC_W-1:0]              credit_vc;
  logic       [NP-1:0]                           load;
  logic       [NP-1:0][NUM_VCS-1:0][ HELD_W-1:0] load_count;
  logic       [NP-1:0]                           live;
  logic       [NP-1:0]                           dead;
  // A port that is not live keeps its committed packets, as after a restart
  // or a PORT_ENABLE change, instead of dropping them as a dead port does
  bit                                            keep_committed;

  for (genvar p = 0; p < NP; p++) begin : g_port
    assign front[p].valid      = front_valid[p];
    assign front[p].next_valid = front_next_valid[p];
    assign front[p].word       = front_word[p];
    assign front[p].index      = front_index[p];
    assign front[p].abort      = front_abort[p];
    assign front[p].discard    = 1'b0;
    assign front[p].discard_vc = '0;
    assign pop[p]              = front[p].pop;
    assign pop_vc[p]           = front[p].pop_vc;

    assign route[p].valid      = route_valid[p];
    assign route[p].port       = route_port[p];
    assign route[p].vc_mask    = route_mask[p];
    assign route[p].rewrite    = route_rewrite[p];
    assign route_ack[p]        = route[p].ack;

    assign available[p]        = credit[p].available;
    assign spend[p]            = credit[p].spend;
    assign spend_vc[p]         = credit[p].spend_vc;

    assign tx_valid[p]         = tx[p].valid;
    assign tx_vc[p]            = tx[p].vc;
    assign tx_flit[p]          = tx[p].flit;
    assign tx[p].ready         = tx_ready[p];
    assign rx_credit[p].valid  = credit_valid[p];
    assign rx_credit[p].vc     = credit_vc[p];
    assign mirror[p].load      = load[p];
    assign mirror[p].count     = load_count[p];
  end

  always_comb begin
    cfg.cfg                  = '0;
    cfg.cfg.port_enable      = '1;
    cfg.cfg.edge_port        = NP'(8'b1000_0110);
    cfg.cfg.packet_timeout   = DEFAULT_PACKET_TIMEOUT;
    cfg.cfg.heartbeat_period = DEFAULT_HEARTBEAT_PERIOD;
    cfg.port_live            = live;
    cfg.port_dead            = dead;
  end

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  // Packets
  int                  packet_count;
  int                  packet_source     [MAX_PACKETS];
  int                  packet_vc         [MAX_PACKETS];
  int                  packet_dest       [MAX_PACKETS];
  logic         [ 3:0] packet_mask       [MAX_PACKETS];
  int                  packet_length     [MAX_PACKETS];
  rewrite_t            packet_rewrite    [MAX_PACKETS];
  logic         [63:0] packet_head       [MAX_PACKETS];
  int                  packet_received   [MAX_PACKETS];
  bit                  packet_done       [MAX_PACKETS];
  bit                  packet_cut        [MAX_PACKETS];
  bit                  packet_may_cut    [MAX_PACKETS];
  bit                  packet_dropped    [MAX_PACKETS];
  longint              packet_start      [MAX_PACKETS];
  longint              packet_routed     [MAX_PACKETS];

  // Input buffers and route units
  queued_t             queue             [         NP] [NUM_VCS] [$];
  route_phase_e        route_phase       [         NP] [NUM_VCS];
  int                  route_timer       [         NP] [NUM_VCS];
  bit                  hold_front        [         NP] [NUM_VCS];
  bit                  route_stall       [         NP] [NUM_VCS];
  bit                  refill_gap;
  bit                  reroute;
  bit                  rerouted_now      [         NP] [NUM_VCS];
  // Route shown in the previous cycle, which an acknowledgement refers to
  int                  shown_dest        [         NP] [NUM_VCS];
  logic [NUM_VCS-1:0]  shown_mask        [         NP] [NUM_VCS];
  bit                  shown_rerouted    [         NP] [NUM_VCS];
  bit                  shown_live        [         NP] [NUM_VCS];
  bit                  packet_changed_grant[MAX_PACKETS];
  int                  changed_grants;
  longint              last_pop          [         NP] [NUM_VCS];

  // Route model of the live bits: heads are routed again on the live bits
  // of every cycle, and a decision shows in the next cycle
  bit                  live_model;
  int                  drop_rate;
  bit                  drop_next         [         NP] [NUM_VCS];
  logic [NP-1:0]       live_before;
  int                  fall_offers;
  int                  live_drops;
  int                  live_withdraws;
  int                  live_moves;
  int                  timer_drops;

  // Output VC0 owner and next owner seen at the interfaces, and how long an
  // owned VC0 flit with a credit has waited
  int                  control_owner     [         NP];
  int                  control_next      [         NP];
  int                  control_wait      [         NP];

  // Downstream buffers
  int                  down_count        [         NP] [NUM_VCS];
  int                  down_open         [         NP] [NUM_VCS];
  int                  credit_rate       [         NP];
  int                  ready_rate        [         NP];

  int unsigned         errors;
  int unsigned         in_reset;
  int unsigned         cycle;
  int unsigned         corrected_events;
  int unsigned         xbar_error_events;
  int unsigned         vote_pulses;
  int unsigned         max_latency;
  string               test_name;
  int unsigned         seed;

  // Rate measurement on one output
  int                  rate_port;
  longint              rate_first;
  longint              rate_last;
  int                  rate_flits;
  longint              rate_end;
  int                  rate_gaps;
  int                  rate_handoffs;
  int                  order_port;
  longint              head_latency;
  int                  order_log         [          $];

  task automatic fail(input string message);
    errors++;
    if (errors < 12) $display("ERROR @%0d: %s", cycle, message);
  endtask

  function automatic int reserved_of(input int port);
    return (port == MGMT_PORT) ? MGMT_VC_RESERVED : VC_RESERVED;
  endfunction

  function automatic int shared_of(input int port);
    return (port == MGMT_PORT) ? MGMT_SHARED_POOL : SHARED_POOL;
  endfunction

  function automatic flit_t flit_of(input queued_t entry);
    flit_t flit;
    flit.kind = entry.kind;
    if (entry.kind == KIND_ERROR) flit.data = body_data(entry.packet, entry.index);
    else if (entry.index == 0) flit.data = packet_head[entry.packet];
    else flit.data = body_data(entry.packet, entry.index);
    return flit;
  endfunction

  function automatic int add_packet(input int source, input int vc, input int dest,
                                    input logic [3:0] mask, input int length);
    int id;
    id                  = packet_count++;
    packet_source[id]   = source;
    packet_vc[id]       = vc;
    packet_dest[id]     = dest;
    packet_mask[id]     = mask;
    packet_length[id]   = length;
    packet_rewrite[id]  = rewrite_t'($urandom_range(0, 15));
    packet_head[id]     = {$urandom(), 16'(id), 16'h0000};
    packet_received[id] = 0;
    packet_done[id]     = 0;
    packet_cut[id]      = 0;
    packet_may_cut[id]  = 0;
    packet_dropped[id]  = 0;
    packet_changed_grant[id] = 0;
    packet_start[id]    = -1;
    for (int i = 0; i < length; i++) begin
      queue[source][vc].push_back('{packet: id, index: i, kind: kind_of(i, length)});
    end
    return id;
  endfunction

  function automatic logic [3:0] class_mask(input int vc);
    case (vc)
      0: return 4'b0001;
      1: return 4'b0010;
      default: return ($urandom_range(0, 3) == 0) ? 4'b0010 : 4'b1100;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, just after the falling edge
  // ---------------------------------------------------------------------------

  task automatic drive();
    for (int p = 0; p < NP; p++) begin
      tx_ready[p]     = ($urandom_range(0, 99) < ready_rate[p]);
      credit_valid[p] = 1'b0;
      credit_vc[p]    = '0;
      if ($urandom_range(0, 99) < credit_rate[p]) begin
        int start;
        start = $urandom_range(0, NUM_VCS - 1);
        for (int k = 0; k < NUM_VCS; k++) begin
          int v;
          v = (start + k) % NUM_VCS;
          if (!credit_valid[p] && down_count[p][v] > 0) begin
            credit_valid[p] = 1'b1;
            credit_vc[p]    = VC_W'(v);
          end
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        front_valid[p][v] = (queue[p][v].size() > 0) && !hold_front[p][v];
        // Staging may refill its second register a cycle after a pop
        front_next_valid[p][v] = (queue[p][v].size() > 1) && !hold_front[p][v]
            && !(refill_gap && last_pop[p][v] == cycle - 1);
        front_word[p][v] = '0;
        front_index[p][v] = '0;
        if (queue[p][v].size() > 0) begin
          front_word[p][v]  = make_front_word(flit_of(queue[p][v][0]));
          front_index[p][v] = INDEX_W'(queue[p][v][0].index);
        end
        // The route unit re-selects a bulk head every cycle until it is
        // granted, so the route may change in the grant cycle
        rerouted_now[p][v] = 0;
        if (reroute && route_phase[p][v] == ROUTE_VALID && v >= VC_ADAPTIVE_A
            && $urandom_range(0, 1) == 1) begin
          if (live_model) begin
            packet_dest[queue[p][v][0].packet] = random_live(packet_dest[queue[p][v][0].packet]);
          end else begin
            packet_dest[queue[p][v][0].packet] = $urandom_range(0, NP - 1);
          end
          packet_mask[queue[p][v][0].packet] = class_mask(v);
          rerouted_now[p][v] = 1;
        end
        route_valid[p][v]   = (route_phase[p][v] == ROUTE_VALID);
        route_port[p][v]    = '0;
        route_mask[p][v]    = '0;
        route_rewrite[p][v] = '0;
        if (queue[p][v].size() > 0) begin
          route_port[p][v]    = PORT_W'(packet_dest[queue[p][v][0].packet]);
          route_mask[p][v]    = packet_mask[queue[p][v][0].packet];
          route_rewrite[p][v] = packet_rewrite[queue[p][v][0].packet];
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sample and check, once the inputs have settled
  // ---------------------------------------------------------------------------

  task automatic sample ();
    int toward[NP];
    bit control_toward[NP];

    // Nothing moves once the first reset edge has passed
    if (!rst_n && in_reset > 0 && (|pop || |tx_valid || |route_ack)) fail("transfer during reset");

    vote_pulses += switch_corrected;
    if (|outq_corrected) fail("output queue repair without an upset");

    for (int o = 0; o < NP; o++) begin
      toward[o]         = 0;
      control_toward[o] = 0;
      corrected_events += events[o].ecc_corrected;
      xbar_error_events += events[o].xbar_error;
    end

    // Acknowledged routes. The acknowledgement comes in the cycle after the
    // grant and refers to the route shown in the grant cycle. A VC0 head
    // acknowledged while the output VC is owned becomes its next owner.
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (route_ack[p][v]) begin
          if (route_phase[p][v] != ROUTE_VALID) fail($sformatf("ack without route %0d/%0d", p, v));
          if (!shown_live[p][v])
            fail($sformatf("input %0d VC %0d granted output %0d in a cycle in which it was not live",
                           p, v, shown_dest[p][v]));
`ifdef HMK_LARGE
          // The large build registers the request, so its grant cycle is the
          // cycle of the acknowledgement
          if (!live[shown_dest[p][v]] || dead[shown_dest[p][v]])
            fail($sformatf("input %0d VC %0d granted output %0d, which is not live now",
                           p, v, shown_dest[p][v]));
`endif
          route_phase[p][v] = ROUTE_ACKED;
          packet_dest[queue[p][v][0].packet] = shown_dest[p][v];
          packet_mask[queue[p][v][0].packet] = shown_mask[p][v];
          if (shown_rerouted[p][v]) begin
            changed_grants++;
            packet_changed_grant[queue[p][v][0].packet] = 1;
          end
`ifndef HMK_LARGE
          // The large build releases an output VC at its column stage, which
          // the pops at the inputs do not show
          if (v == VC_CONTROL) begin
            int o;
            o = packet_dest[queue[p][v][0].packet];
            if (control_owner[o] < 0) begin
              control_owner[o] = queue[p][v][0].packet;
            end else if (control_next[o] < 0) begin
              control_next[o] = queue[p][v][0].packet;
            end else begin
              fail($sformatf("output %0d VC0 given to a third packet", o));
            end
          end
`endif
        end
      end
    end

    // Grants
    for (int p = 0; p < NP; p++) begin
      if (pop[p]) begin
        queued_t entry;
        int      v;
        v = int'(pop_vc[p]);
        if (queue[p][v].size() == 0 || !front_valid[p][v]) begin
          fail($sformatf("input %0d popped VC %0d with no valid front", p, v));
          continue;
        end
        entry = queue[p][v][0];
        toward[packet_dest[entry.packet]]++;
        if (v == VC_CONTROL) control_toward[packet_dest[entry.packet]] = 1;
        if (is_start(entry.kind)) begin
          if (!(route_phase[p][v] == ROUTE_ACKED
                || (route_phase[p][v] == ROUTE_VALID && route_ack[p][v]))) begin
            fail($sformatf("head of packet %0d left without a VC", entry.packet));
          end
`ifndef HMK_LARGE
          if (v == VC_CONTROL && control_owner[packet_dest[entry.packet]] != entry.packet) begin
            fail($sformatf(
                 "packet %0d took output VC0 held by %0d",
                 entry.packet,
                 control_owner[packet_dest[entry.packet]]
                 ));
          end
`endif
        end
      end
    end
`ifndef HMK_LARGE
    for (int o = 0; o < NP; o++) begin
      if (toward[o] > 1) fail($sformatf("output %0d granted %0d flits", o, toward[o]));
    end
`endif

    // The subswitch buffers of the large build add their own cycles
`ifndef HMK_LARGE
    // VC0 strictly first: an owned VC0 flit with a credit leaves within two
    // cycles, one to be picked at its input and one to win its output
    for (int o = 0; o < NP; o++) begin
      int owner;
      owner = control_owner[o];
      if (owner >= 0 && !packet_done[owner]) begin
        int p;
        p = packet_source[owner];
        if (front_valid[p][VC_CONTROL] && queue[p][VC_CONTROL][0].packet == owner
            && available[o][VC_CONTROL] && !control_toward[o]) begin
          control_wait[o]++;
          if (control_wait[o] > 2) fail($sformatf("output %0d passed over an owned VC0 flit", o));
        end else begin
          control_wait[o] = 0;
        end
      end else begin
        control_wait[o] = 0;
      end
    end
`endif

    // Queue updates
    for (int p = 0; p < NP; p++) begin
      if (pop[p] && queue[p][int'(pop_vc[p])].size() > 0) begin
        queued_t entry;
        int      v;
        v              = int'(pop_vc[p]);
        entry          = queue[p][v].pop_front();
        last_pop[p][v] = cycle;
        if (is_start(entry.kind)) route_phase[p][v] = ROUTE_NONE;
        if (is_end(
                entry.kind
            ) && v == VC_CONTROL && control_owner[packet_dest[entry.packet]] == entry.packet) begin
          control_owner[packet_dest[entry.packet]] = control_next[packet_dest[entry.packet]];
          control_next[packet_dest[entry.packet]]  = -1;
        end
      end
    end

    // Transmitted flits
    for (int o = 0; o < NP; o++) begin
      if (tx_valid[o] && tx_ready[o]) receive(o, int'(tx_vc[o]), tx_flit[o]);
      if (credit_valid[o]) down_count[o][int'(credit_vc[o])]--;
    end

    if (live_model) route_again();

    // Route units
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        case (route_phase[p][v])
          ROUTE_NONE: begin
            if (queue[p][v].size() > 0 && is_start(queue[p][v][0].kind)) begin
              route_phase[p][v] = ROUTE_WAIT;
              route_timer[p][v] = ROUTE_DELAY;
              if (packet_start[queue[p][v][0].packet] < 0)
                packet_start[queue[p][v][0].packet] = cycle;
            end
          end
          ROUTE_WAIT: begin
            int id;
            id = queue[p][v][0].packet;
            route_timer[p][v]--;
            // A head is first routed to a live port only
            if (live_model && !live[packet_dest[id]] && v >= VC_ADAPTIVE_A
                && packet_mask[id] != 4'b0010) begin
              packet_dest[id] = random_live(packet_dest[id]);
            end
            if (route_timer[p][v] <= 0 && !route_stall[p][v]
                && !(live_model && !live[packet_dest[id]])) begin
              route_phase[p][v] = ROUTE_VALID;
              packet_routed[queue[p][v][0].packet] = cycle + 1;
            end
          end
          default: ;
        endcase
      end
    end

    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        shown_dest[p][v]     = int'(route_port[p][v]);
        shown_mask[p][v]     = route_mask[p][v];
        shown_rerouted[p][v] = rerouted_now[p][v];
        shown_live[p][v]     = live[route_port[p][v]] && !dead[route_port[p][v]];
      end
    end
    live_before = live;
  endtask

  // A live port other than the current one, or the current one when no
  // other is live
  function automatic int random_live(input int current);
    int choices[$];
    for (int o = 0; o < NP; o++) begin
      if (live[o] && o != current) choices.push_back(o);
    end
    return (choices.size() == 0) ? current : choices[$urandom_range(0, choices.size() - 1)];
  endfunction

  // The route unit discards a dropped head, and the next head comes to the
  // front
  task automatic discard_front(input int p, input int v);
    int id;
    id = queue[p][v][0].packet;
    packet_dropped[id] = 1;
    packet_may_cut[id] = 1;
    while (queue[p][v].size() > 0 && queue[p][v][0].packet == id) void'(queue[p][v].pop_front());
    route_phase[p][v] = ROUTE_NONE;
    drop_next[p][v]   = 0;
  endtask

  // Heads are routed again on the live bits of this cycle. A VC0 offer is
  // withdrawn while its port is not live, a VC1-class head with no live
  // port is dropped, and an adaptive head moves to another live port. An
  // adaptive head may also be dropped with its port live, as when its
  // escape timer ends on a group with no live port.
  task automatic route_again();
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        int  id;
        bit  here;
        if (queue[p][v].size() == 0) continue;
        id   = queue[p][v][0].packet;
        here = live[packet_dest[id]];
        if (route_valid[p][v] && !live[route_port[p][v]] && live_before[route_port[p][v]])
          fall_offers++;
        case (route_phase[p][v])
          ROUTE_OFF: begin
            if (drop_next[p][v]) discard_front(p, v);
            else if (here) route_phase[p][v] = ROUTE_VALID;
          end
          ROUTE_VALID: begin
            if (v == VC_CONTROL) begin
              if (!here) begin
                route_phase[p][v] = ROUTE_OFF;
                live_withdraws++;
              end
            end else if (packet_mask[id] == 4'b0010) begin
              if (!here) begin
                route_phase[p][v] = ROUTE_OFF;
                drop_next[p][v]   = 1;
                live_drops++;
              end
            end else if (!here || $urandom_range(0, 999) < drop_rate) begin
              if (here) begin
                route_phase[p][v] = ROUTE_OFF;
                drop_next[p][v]   = 1;
                timer_drops++;
              end else if (random_live(packet_dest[id]) == packet_dest[id]) begin
                route_phase[p][v] = ROUTE_OFF;
                drop_next[p][v]   = 1;
                live_drops++;
              end else begin
                packet_dest[id] = random_live(packet_dest[id]);
                live_moves++;
              end
            end
          end
          default: ;
        endcase
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Downstream buffer and scoreboard
  // ---------------------------------------------------------------------------

  task automatic receive(input int o, input int w, input flit_t flit);
    int shared;
    int id;
    int index;

    shared = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (down_count[o][v] > reserved_of(o)) shared += down_count[o][v] - reserved_of(o);
    end
    if (!(down_count[o][w] < reserved_of(o) || shared < shared_of(o))) begin
      fail($sformatf("credit violation on output %0d VC %0d", o, w));
    end
    down_count[o][w]++;

    // A head that follows an end flit on the measured output must come in
    // the next cycle when the link and the credits never stall
    if (o == rate_port) begin
      if (rate_first < 0) rate_first = cycle;
      rate_last = cycle;
      rate_flits++;
      if (is_start(flit.kind) && rate_end >= 0) begin
        rate_handoffs++;
        if (cycle != rate_end + 1) rate_gaps++;
      end
      if (is_end(flit.kind)) rate_end = cycle;
    end

    id    = int'(flit.data[31:16]);
    index = int'(flit.data[15:0]);
    if (o == order_port) order_log.push_back(id);
    if (flit.kind == KIND_ERROR) begin
      id = down_open[o][w];
      if (id < 0) begin
        fail($sformatf("error end mark on output %0d VC %0d with no packet open", o, w));
        return;
      end
      if (!packet_may_cut[id]) fail($sformatf("packet %0d cut unexpectedly", id));
      packet_cut[id]  = 1;
      packet_done[id] = 1;
      down_open[o][w] = -1;
      return;
    end
    if (id >= packet_count) begin
      fail($sformatf("unknown flit on output %0d: %h", o, flit.data));
      return;
    end
    if (is_start(flit.kind)) begin
      logic [63:0] expected;
      expected = rewrite_head(packet_head[id], packet_rewrite[id]);
      if (down_open[o][w] >= 0) fail($sformatf("packet %0d interleaves on %0d/%0d", id, o, w));
      if (packet_dest[id] != o) fail($sformatf("packet %0d on output %0d", id, o));
      if (!packet_mask[id][w]) fail($sformatf("packet %0d on VC %0d outside its mask", id, w));
      if (flit.data !== expected)
        fail($sformatf("packet %0d head %h expected %h", id, flit.data, expected));
      if (packet_received[id] != 0) fail($sformatf("packet %0d head twice", id));
      head_latency = cycle - packet_routed[id];
    end else begin
      if (down_open[o][w] != id)
        fail($sformatf("packet %0d flit out of place on %0d/%0d", id, o, w));
      if (index != packet_received[id])
        fail($sformatf("packet %0d index %0d expected %0d", id, index, packet_received[id]));
      if (flit.data !== body_data(id, index)) fail($sformatf("packet %0d body corrupted", id));
    end
    if (flit.kind != kind_of(packet_received[id], packet_length[id])) begin
      fail($sformatf("packet %0d flit %0d kind %s", id, packet_received[id], flit.kind.name()));
    end
    packet_received[id]++;
    down_open[o][w] = is_end(flit.kind) ? -1 : id;
    if (is_end(flit.kind)) begin
      packet_done[id] = 1;
      if (cycle - packet_start[id] > max_latency) max_latency = cycle - packet_start[id];
    end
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
      #1 load = '0;
      front_abort = '0;
      in_reset    = rst_n ? 0 : in_reset + 1;
      cycle++;
    end
  end

  task automatic step();
    int unsigned now;
    now = cycle;
    wait (cycle != now);
  endtask

  task automatic drain(input int limit);
    int idle;
    idle = 0;
    while (idle < 200) begin
      bit busy;
      busy = 0;
      for (int p = 0; p < NP; p++) begin
        for (int v = 0; v < NUM_VCS; v++) if (queue[p][v].size() > 0) busy = 1;
      end
      idle = busy ? 0 : idle + 1;
      step();
      if (cycle > limit) begin
        fail("traffic did not drain");
        break;
      end
    end
  endtask

  task automatic finish_checks();
    for (int id = 0; id < packet_count; id++) begin
      if (packet_dropped[id] && packet_received[id] != 0)
        fail($sformatf("dropped packet %0d left on output %0d", id, packet_dest[id]));
      if (!packet_done[id] && !packet_may_cut[id]) begin
        fail($sformatf(
             "packet %0d lost (%0d of %0d flits)", id, packet_received[id], packet_length[id]));
      end
    end
    if (max_latency > LATENCY_LIMIT) fail($sformatf("latency %0d over the bound", max_latency));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_random();
    for (int n = 0; n < 800; n++) begin
      int p;
      int v;
      p = $urandom_range(0, NP - 1);
      v = $urandom_range(0, NUM_VCS - 1);
      void'(add_packet(p, v, $urandom_range(0, NP - 1), class_mask(v), $urandom_range(1, 8)));
    end
    for (int o = 0; o < NP; o++) begin
      credit_rate[o] = $urandom_range(20, 100);
      ready_rate[o]  = $urandom_range(70, 100);
    end
    drain(60000);
  endtask

  // Back-to-back packets on one output VC from two inputs
  task automatic test_rate();
    real rate;
    rate_port = 3;
    for (int n = 0; n < 40; n++) begin
      void'(add_packet(1, VC_CONTROL, 3, 4'b0001, 8));
      void'(add_packet(2, VC_CONTROL, 3, 4'b0001, 8));
    end
    drain(20000);
    rate = real'(rate_flits) / real'(rate_last - rate_first + 1);
    $display("FIGURE back_to_back_one_output_vc %.3f flits/cycle", rate);
    if (rate < 0.97) fail($sformatf("back-to-back rate %.3f", rate));
  endtask

  // One input VC streams 32-flit packets with a slow staging refill, and
  // every packet must leave at one flit per cycle
  task automatic test_stream();
    refill_gap = 1;
    rate_port  = 3;
    for (int round = 0; round < 2; round++) begin
      int vc;
      vc = (round == 0) ? VC_CONTROL : VC_ADAPTIVE_A;
      rate_first = -1;
      rate_flits = 0;
      void'(add_packet(1, vc, 3, (vc == VC_CONTROL) ? 4'b0001 : 4'b1100, 32));
      drain(cycle + 2000);
      $display("FIGURE switch_stream_vc%0d %0d flits in %0d cycles", vc, rate_flits,
               rate_last - rate_first + 1);
      if (rate_flits != 32 || rate_last - rate_first + 1 != 32)
        fail(
            $sformatf(
            "VC%0d stream took %0d cycles for %0d flits", vc, rate_last - rate_first + 1, rate_flits
            ));
    end
  endtask

  // Seven inputs send VC0 packets to one output, which must stay busy
  task automatic test_handoff();
    real utilization;
    rate_port = 3;
    for (int n = 0; n < 30; n++) begin
      for (int p = 0; p < NP; p++) begin
        if (p != 3) void'(add_packet(p, VC_CONTROL, 3, 4'b0001, $urandom_range(1, 16)));
      end
    end
    drain(40000);
    utilization = real'(rate_flits) / real'(rate_last - rate_first + 1);
    $display("FIGURE switch_hotspot_output_utilization %.3f", utilization);
    $display("FIGURE switch_handoff_idle_cycles %0d of %0d handoffs", rate_gaps, rate_handoffs);
    if (rate_handoffs < 200) fail($sformatf("only %0d handoffs seen", rate_handoffs));
    if (rate_gaps != 0) fail($sformatf("%0d handoffs left an idle cycle", rate_gaps));
    if (utilization < 0.999) fail($sformatf("output busy %.3f of the time", utilization));
  endtask

  // Every input sends VC0 to one output, with bulk competing
  task automatic test_conflict();
    for (int n = 0; n < 20; n++) begin
      for (int p = 0; p < NP; p++) begin
        if (p != 3) begin
          void'(add_packet(p, VC_CONTROL, 3, 4'b0001, $urandom_range(1, 8)));
          void'(add_packet(p, VC_ADAPTIVE_A, 3, 4'b1100, $urandom_range(1, 8)));
        end
      end
    end
    credit_rate[3] = 60;
    drain(40000);
  endtask

  // The packet that reached the front first goes first, whatever its port
  task automatic test_age();
    for (int round = 0; round < 2; round++) begin
      int first;
      int second;
      int early;
      int late;
      early      = (round == 0) ? 2 : 1;
      late       = (round == 0) ? 1 : 2;
      order_port = 3;
      order_log.delete();
      first = add_packet(early, VC_ADAPTIVE_A, 3, 4'b1100, 8);
      step();
      second = add_packet(late, VC_ADAPTIVE_A, 3, 4'b1100, 8);
      drain(cycle + 2000);
      // Every flit of the older packet leaves before any of the younger
      if (order_log.size() != 16)
        fail($sformatf("round %0d: %0d flits seen", round, order_log.size()));
      for (int k = 0; k < order_log.size(); k++) begin
        if (order_log[k] != ((k < 8) ? first : second)) begin
          fail($sformatf(
               "round %0d: flit %0d of packet %0d out of age order", round, k, order_log[k]));
          break;
        end
      end
    end
  endtask

  // Flip bits of the crossbar output register by force
  task automatic flip_at(input int id, input int index, input int bits);
    xbar_word_t [NP-1:0] words;
    int guard;
    guard = 0;
`ifndef HMK_LARGE
    while (guard < 2000) begin
      @(negedge clk);
      if (u_switch.u_xbar.out_valid[3] && u_switch.u_xbar.out_word_q[3].flit.index == INDEX_W'(index)
          && u_switch.u_xbar.out_word_q[3].flit.flit.data[31:16] == 16'(id)) begin
        // The register output is forced until just after the edge, which
        // is what an upset of the register looks like to the output queue
        words = u_switch.u_xbar.out_word_q;
        words[3].flit.flit.data[40] ^= 1'b1;
        if (bits > 1) words[3].flit.flit.data[7] ^= 1'b1;
        force u_switch.u_xbar.out_word = words;
        @(posedge clk);
        #1 release u_switch.u_xbar.out_word;
        return;
      end
      guard++;
    end
`endif
    fail("flip target never seen");
  endtask

  task automatic test_flip();
    int clean;
    int cut;
    int after;
    clean = add_packet(1, VC_CONTROL, 3, 4'b0001, 8);
    cut = add_packet(1, VC_CONTROL, 3, 4'b0001, 8);
    after = add_packet(1, VC_CONTROL, 3, 4'b0001, 8);
    packet_may_cut[cut] = 1;
    fork
      begin
        flip_at(clean, 3, 1);
        flip_at(cut, 2, 2);
      end
      drain(5000);
    join
    if (corrected_events != 1) fail($sformatf("%0d corrections counted", corrected_events));
    if (xbar_error_events != 1) fail($sformatf("%0d crossbar errors counted", xbar_error_events));
    if (!packet_cut[cut] || packet_received[cut] != 2) fail("double flip did not cut the packet");
    if (packet_cut[clean] || packet_received[clean] != 8) fail("single flip altered the packet");
    if (!packet_done[after]) fail("packet after the cut lost");
  endtask

  // One bit of one copy, chosen at random
  `define HMK_FLIP_COPY(path) \
    begin \
      int unsigned copy_index; \
      int unsigned bit_index; \
      copy_index = $urandom % 3; \
      bit_index = $urandom % $bits(path.copy_q[0]); \
      path.copy_q[copy_index][bit_index] = ~path.copy_q[copy_index][bit_index]; \
    end

  localparam int unsigned UPSET_GROUPS = 9;

  task automatic flip_group(input int unsigned group);
    int unsigned unit;
    unit = $urandom % NP;
`ifndef HMK_LARGE
    case (group)
      0: begin
        case (unit)
          0: `HMK_FLIP_COPY(u_switch.g_vcalloc[0].u_vcalloc.u_state)
          1: `HMK_FLIP_COPY(u_switch.g_vcalloc[1].u_vcalloc.u_state)
          2: `HMK_FLIP_COPY(u_switch.g_vcalloc[2].u_vcalloc.u_state)
          3: `HMK_FLIP_COPY(u_switch.g_vcalloc[3].u_vcalloc.u_state)
          4: `HMK_FLIP_COPY(u_switch.g_vcalloc[4].u_vcalloc.u_state)
          5: `HMK_FLIP_COPY(u_switch.g_vcalloc[5].u_vcalloc.u_state)
          6: `HMK_FLIP_COPY(u_switch.g_vcalloc[6].u_vcalloc.u_state)
          default: `HMK_FLIP_COPY(u_switch.g_vcalloc[7].u_vcalloc.u_state)
        endcase
      end
      1: begin
        case (unit)
          0: `HMK_FLIP_COPY(u_switch.g_vcalloc[0].u_vcalloc.u_grantable)
          1: `HMK_FLIP_COPY(u_switch.g_vcalloc[1].u_vcalloc.u_grantable)
          2: `HMK_FLIP_COPY(u_switch.g_vcalloc[2].u_vcalloc.u_grantable)
          3: `HMK_FLIP_COPY(u_switch.g_vcalloc[3].u_vcalloc.u_grantable)
          4: `HMK_FLIP_COPY(u_switch.g_vcalloc[4].u_vcalloc.u_grantable)
          5: `HMK_FLIP_COPY(u_switch.g_vcalloc[5].u_vcalloc.u_grantable)
          6: `HMK_FLIP_COPY(u_switch.g_vcalloc[6].u_vcalloc.u_grantable)
          default: `HMK_FLIP_COPY(u_switch.g_vcalloc[7].u_vcalloc.u_grantable)
        endcase
      end
      2: `HMK_FLIP_COPY(u_switch.u_swalloc.u_pick)
      3: begin
        case (unit)
          0: `HMK_FLIP_COPY(u_switch.u_swalloc.g_record[0].u_record)
          1: `HMK_FLIP_COPY(u_switch.u_swalloc.g_record[1].u_record)
          2: `HMK_FLIP_COPY(u_switch.u_swalloc.g_record[2].u_record)
          3: `HMK_FLIP_COPY(u_switch.u_swalloc.g_record[3].u_record)
          4: `HMK_FLIP_COPY(u_switch.u_swalloc.g_record[4].u_record)
          5: `HMK_FLIP_COPY(u_switch.u_swalloc.g_record[5].u_record)
          6: `HMK_FLIP_COPY(u_switch.u_swalloc.g_record[6].u_record)
          default: `HMK_FLIP_COPY(u_switch.u_swalloc.g_record[7].u_record)
        endcase
      end
      4: `HMK_FLIP_COPY(u_switch.u_xbar.u_valid)
      5: begin
        case (unit)
          0: `HMK_FLIP_COPY(u_switch.g_vcalloc[0].u_vcalloc.g_pending.u_pending)
          1: `HMK_FLIP_COPY(u_switch.g_vcalloc[1].u_vcalloc.g_pending.u_pending)
          2: `HMK_FLIP_COPY(u_switch.g_vcalloc[2].u_vcalloc.g_pending.u_pending)
          3: `HMK_FLIP_COPY(u_switch.g_vcalloc[3].u_vcalloc.g_pending.u_pending)
          4: `HMK_FLIP_COPY(u_switch.g_vcalloc[4].u_vcalloc.g_pending.u_pending)
          5: `HMK_FLIP_COPY(u_switch.g_vcalloc[5].u_vcalloc.g_pending.u_pending)
          6: `HMK_FLIP_COPY(u_switch.g_vcalloc[6].u_vcalloc.g_pending.u_pending)
          default: `HMK_FLIP_COPY(u_switch.g_vcalloc[7].u_vcalloc.g_pending.u_pending)
        endcase
      end
      6: begin
        case (unit)
          0: `HMK_FLIP_COPY(u_switch.u_swalloc.g_grant[0].u_grant)
          1: `HMK_FLIP_COPY(u_switch.u_swalloc.g_grant[1].u_grant)
          2: `HMK_FLIP_COPY(u_switch.u_swalloc.g_grant[2].u_grant)
          3: `HMK_FLIP_COPY(u_switch.u_swalloc.g_grant[3].u_grant)
          4: `HMK_FLIP_COPY(u_switch.u_swalloc.g_grant[4].u_grant)
          5: `HMK_FLIP_COPY(u_switch.u_swalloc.g_grant[5].u_grant)
          6: `HMK_FLIP_COPY(u_switch.u_swalloc.g_grant[6].u_grant)
          default: `HMK_FLIP_COPY(u_switch.u_swalloc.g_grant[7].u_grant)
        endcase
      end
      7: `HMK_FLIP_COPY(u_switch.u_swalloc.u_after)
      default: `HMK_FLIP_COPY(u_switch.u_xbar.u_select)
    endcase
`endif
  endtask

  // Random traffic with a single flipped copy every few cycles. Every flip
  // must show as exactly one repair pulse, and no flit may change.
  task automatic test_upset();
    int unsigned flips[UPSET_GROUPS];
    int unsigned missed[UPSET_GROUPS];
    for (int n = 0; n < 500; n++) begin
      int p;
      int v;
      p = $urandom_range(0, NP - 1);
      v = $urandom_range(0, NUM_VCS - 1);
      void'(add_packet(p, v, $urandom_range(0, NP - 1), class_mask(v), $urandom_range(1, 8)));
    end
    for (int o = 0; o < NP; o++) begin
      credit_rate[o] = $urandom_range(40, 100);
      ready_rate[o]  = $urandom_range(70, 100);
    end
    for (int k = 0; k < UPSET_GROUPS; k++) begin
      flips[k]  = 0;
      missed[k] = 0;
    end
    repeat (20) step();
    for (int n = 0; n < 1000; n++) begin
      int unsigned pulses_before;
      int unsigned group;
      group = n % UPSET_GROUPS;
      repeat ($urandom_range(1, 4)) step();
      pulses_before = vote_pulses;
      flip_group(group);
      flips[group]++;
      step();
      if (vote_pulses != pulses_before + 1) missed[group]++;
    end
    drain(80000);
    for (int k = 0; k < UPSET_GROUPS; k++) begin
      $display("switch_upset: group %0d, %0d flips, %0d without one repair pulse", k, flips[k],
               missed[k]);
      if (flips[k] == 0 || missed[k] != 0) fail($sformatf("group %0d repairs not seen", k));
    end
  endtask

  // A dead output takes an error end mark without a credit and frees its VC
  task automatic test_dead();
    int first;
    int second;
    int start;
    credit_rate[5] = 0;
    load[5] = 1'b1;
    load_count[5] = '0;
    load_count[5][VC_ESCAPE] = HELD_W'(VC_RESERVED + SHARED_POOL - 1);
    down_count[5][VC_ESCAPE] = VC_RESERVED + SHARED_POOL - 1;
    step();
    first = add_packet(1, VC_ESCAPE, 5, 4'b0010, 6);
    packet_may_cut[first] = 1;
    repeat (60) step();
    if (packet_received[first] != 1) fail("head did not pass on the last credit");
    if (queue[1][VC_ESCAPE].size() != 5) fail("bodies moved without credit");

    // Link dies, the input truncates the packet
    live[5] = 1'b0;
    repeat (4) step();
    queue[1][VC_ESCAPE].delete();
    queue[1][VC_ESCAPE].push_back('{packet: first, index: 1, kind: KIND_ERROR});
    start = cycle;
    while (queue[1][VC_ESCAPE].size() > 0 && cycle < start + 100) step();
    if (queue[1][VC_ESCAPE].size() > 0) fail("error end mark not granted to the dead output");
    repeat (10) step();

    // Link returns with a fresh peer
    live[5] = 1'b1;
    load[5] = 1'b1;
    load_count[5] = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      down_count[5][v] = 0;
      down_open[5][v]  = -1;
    end
    credit_rate[5] = 100;
    step();
    second = add_packet(2, VC_ESCAPE, 5, 4'b0010, 6);
    drain(cycle + 2000);
    if (!packet_done[second]) fail("escape VC not released by the error end mark");
  endtask

  // No output VC of a port declared dead is granted, although the registered
  // live bit still shows the port for a cycle or two after the decision
  task automatic test_dead_grant();
    int first;
    int second;
    dead[5] = 1'b1;
    step();
    first  = add_packet(1, VC_CONTROL, 5, 4'b0001, 3);
    second = add_packet(2, VC_ESCAPE, 5, 4'b0010, 2);
    repeat (40) step();
    if (packet_received[first] != 0 || packet_received[second] != 0)
      fail("a head was granted an output VC of a dead port");
    dead[5] = 1'b0;
    drain(cycle + 2000);
    if (!packet_done[first] || !packet_done[second]) fail("heads not granted once the port lived");
  endtask

  // An abort frees a VC whose head never left
  task automatic test_abort();
    int first;
    int second;
    first = add_packet(1, VC_CONTROL, 3, 4'b0001, 4);
    packet_may_cut[first] = 1;
    hold_front[1][VC_CONTROL] = 1;
    repeat (10) step();
    if (route_phase[1][VC_CONTROL] != ROUTE_ACKED) fail("held head was not given a VC");
    second = add_packet(2, VC_CONTROL, 3, 4'b0001, 4);
    repeat (10) step();
    if (packet_received[second] != 0) fail("second packet passed while VC0 was held");
    front_abort[1][VC_CONTROL] = 1'b1;
    queue[1][VC_CONTROL].delete();
    hold_front[1][VC_CONTROL]  = 0;
    route_phase[1][VC_CONTROL] = ROUTE_NONE;
    control_owner[3]           = control_next[3];
    control_next[3]            = -1;
    step();
    drain(cycle + 2000);
    if (!packet_done[second]) fail("abort did not release output VC0");
  endtask

  // Aborts in the cycle in which a registered grant or release is applied.
  // (a) A VC0 head is aborted in the cycle after its VC grant, with its front
  // still shown valid, so it must neither leave nor keep the VC. (b) The
  // packet behind a tail is aborted in the cycle in which the tail's release
  // is applied, while the next owner takes the VC, which the abort must not
  // free.
  task automatic test_abort_apply();
    int head;
    int late;
    int first;
    int behind;
    int next;
    int after;
    int waited;

    head = add_packet(2, VC_CONTROL, 6, 4'b0001, 4);
    packet_may_cut[head] = 1;
    waited = 0;
    do begin
      step();
      waited++;
    end while (!u_switch.granted[2*NUM_VCS+VC_CONTROL] && waited < 100);
    if (waited >= 100) fail("head was never granted a VC");
    front_abort[2][VC_CONTROL] = 1'b1;
    step();
    queue[2][VC_CONTROL].delete();
    route_phase[2][VC_CONTROL] = ROUTE_NONE;
    late = add_packet(5, VC_CONTROL, 6, 4'b0001, 4);
    drain(cycle + 2000);
    if (packet_received[head] != 0) fail("aborted head left on a dropped grant");
    if (!packet_done[late]) fail("dropped grant kept output VC0");

    first  = add_packet(3, VC_CONTROL, 5, 4'b0001, 6);
    behind = add_packet(3, VC_CONTROL, 1, 4'b0001, 4);
    packet_may_cut[behind] = 1;
    waited = 0;
    while (control_owner[5] != first && waited < 100) begin
      step();
      waited++;
    end
    if (waited >= 100) fail("first packet was never given output 5 VC0");
    next  = add_packet(4, VC_CONTROL, 5, 4'b0001, 6);
    after = add_packet(6, VC_CONTROL, 5, 4'b0001, 3);
    waited = 0;
    do begin
      step();
      waited++;
    end while (!u_switch.release_valid[5] && waited < 200);
    if (waited >= 200) fail("first packet never released its VC");
    front_abort[3][VC_CONTROL] = 1'b1;
    if (queue[3][VC_CONTROL].size() > 0 && queue[3][VC_CONTROL][0].packet == behind) begin
      queue[3][VC_CONTROL].delete();
      route_phase[3][VC_CONTROL] = ROUTE_NONE;
    end else begin
      fail("packet behind the first one was not at the front");
    end
    drain(cycle + 2000);
    if (!packet_done[first] || !packet_done[next] || !packet_done[after])
      fail("a packet on output 5 VC0 was lost after the abort");
    if (packet_received[behind] != 0) fail("aborted packet left");
  endtask

  // Bulk routes change every cycle until granted, under random traffic. A
  // head whose route changed in its grant cycle is held at the front and
  // then aborted, which must free its own output VC and no other. The
  // checker compares every allocation record with the owners.
  task automatic test_reroute();
    int aborted;
    int aborted_changed;
    reroute = 1;
    for (int n = 0; n < 600; n++) begin
      int p;
      int v;
      p = $urandom_range(0, NP - 1);
      v = $urandom_range(0, NUM_VCS - 1);
      void'(add_packet(p, v, $urandom_range(0, NP - 1), class_mask(v), $urandom_range(1, 8)));
    end
    for (int o = 0; o < NP; o++) begin
      credit_rate[o] = $urandom_range(30, 100);
      ready_rate[o]  = $urandom_range(70, 100);
    end

    aborted = 0;
    aborted_changed = 0;
    for (int k = 0; k < 400 && aborted_changed < 40; k++) begin
      int p;
      int v;
      int id;
      int waited;
      p = $urandom_range(0, NP - 1);
      v = $urandom_range(VC_ADAPTIVE_A, NUM_VCS - 1);
      if (queue[p][v].size() == 0 || queue[p][v][0].index != 0) begin
        step();
        continue;
      end
      id = queue[p][v][0].packet;
      hold_front[p][v] = 1;
      waited = 0;
      while (route_phase[p][v] != ROUTE_ACKED && waited < 400) begin
        step();
        waited++;
      end
      repeat ($urandom_range(0, 3)) step();
      if (route_phase[p][v] == ROUTE_ACKED) begin
        aborted++;
        if (packet_changed_grant[id]) aborted_changed++;
      end
      packet_may_cut[id] = 1;
      front_abort[p][v]  = 1'b1;
      while (queue[p][v].size() > 0 && queue[p][v][0].packet == id) void'(queue[p][v].pop_front());
      route_phase[p][v] = ROUTE_NONE;
      hold_front[p][v]  = 0;
      step();
    end
    drain(cycle + 60000);
    $display("FIGURE switch_reroute_changed_grants %0d", changed_grants);
    $display("FIGURE switch_reroute_aborts %0d after a grant, %0d of them in a route change cycle",
             aborted, aborted_changed);
    if (changed_grants < 100) fail($sformatf("only %0d grants in a route change cycle", changed_grants));
    if (aborted_changed < 20)
      fail($sformatf("only %0d aborts after a grant in a route change cycle", aborted_changed));
  endtask

  // Shows the route of a head held unrouted from the next cycle on
  task automatic offer(input int p, input int v);
    if (route_phase[p][v] != ROUTE_WAIT) fail($sformatf("head of %0d/%0d was not held", p, v));
    route_stall[p][v] = 0;
    route_phase[p][v] = ROUTE_VALID;
    packet_routed[queue[p][v][0].packet] = cycle;
  endtask

  // The route unit drops, withdraws or moves a head in the cycle in which
  // the head is offered, without seeing a grant of that cycle. No output VC
  // may be granted for the old route, and the head behind a dropped one
  // must leave on its own route.
  task automatic test_grant_cycle();
    int first;
    int behind;
    int late;
    keep_committed = 1;

    // (a) The escape port stops being live in the offer cycle, and the head
    // is dropped because no port of its group is live
    route_stall[1][VC_ESCAPE] = 1;
    first  = add_packet(1, VC_ESCAPE, 5, 4'b0010, 2);
    behind = add_packet(1, VC_ESCAPE, 2, 4'b0010, 2);
    repeat (ROUTE_DELAY + 3) step();
    offer(1, VC_ESCAPE);
    live[5] = 1'b0;
    step();
    route_phase[1][VC_ESCAPE] = ROUTE_OFF;
    step();
    discard_front(1, VC_ESCAPE);
    repeat (20) step();
    live[5] = 1'b1;
    drain(cycle + 2000);
    if (!packet_done[behind]) fail("(a) packet behind the dropped head lost");

    // (b) The port stays live, and the adaptive head is dropped in the offer
    // cycle, as when its escape timer ends on a group with no live port. The
    // grant of that cycle must leave output 6 VC2 free for a later packet.
    route_stall[3][VC_ADAPTIVE_A] = 1;
    first  = add_packet(3, VC_ADAPTIVE_A, 6, 4'b1100, 2);
    behind = add_packet(3, VC_ADAPTIVE_A, 4, 4'b1100, 2);
    repeat (ROUTE_DELAY + 3) step();
    offer(3, VC_ADAPTIVE_A);
    step();
    route_phase[3][VC_ADAPTIVE_A] = ROUTE_OFF;
`ifndef HMK_LARGE
    // The head is granted and picked for the output stage in the offer
    // cycle, so the next cycle would send it from the grant register
    if (!u_switch.granted[3*NUM_VCS+VC_ADAPTIVE_A]) fail("(b) the head was not granted a VC");
    if (!u_switch.u_swalloc.pick_q[3].valid
        || u_switch.u_swalloc.pick_q[3].vc != VC_W'(VC_ADAPTIVE_A))
      fail("(b) the head was not picked in the offer cycle");
`endif
    step();
    discard_front(3, VC_ADAPTIVE_A);
    late = add_packet(2, VC_ADAPTIVE_A, 6, 4'b0100, 3);
    drain(cycle + 2000);
    if (!packet_done[behind]) fail("(b) packet behind the dropped head lost");
    if (!packet_done[late]) fail("(b) output 6 VC2 kept by a grant that was not acknowledged");

    // (c) A VC0 offer is withdrawn because its port stops being live, and
    // the head is offered on the substitute port once its group opens
    route_stall[4][VC_CONTROL] = 1;
    first = add_packet(4, VC_CONTROL, 6, 4'b0001, 3);
    repeat (ROUTE_DELAY + 3) step();
    offer(4, VC_CONTROL);
    live[6] = 1'b0;
    step();
    route_phase[4][VC_CONTROL] = ROUTE_OFF;
    repeat (30) step();
    packet_dest[first] = 7;
    route_phase[4][VC_CONTROL] = ROUTE_VALID;
    drain(cycle + 2000);
    live[6] = 1'b1;
    if (!packet_done[first]) fail("(c) withdrawn VC0 head lost");

    // (d) An adaptive head whose port stops being live in the offer cycle
    // moves to a live port
    route_stall[2][VC_ADAPTIVE_B] = 1;
    first = add_packet(2, VC_ADAPTIVE_B, 1, 4'b1100, 2);
    repeat (ROUTE_DELAY + 3) step();
    offer(2, VC_ADAPTIVE_B);
    live[1] = 1'b0;
    step();
    packet_dest[first] = 3;
    drain(cycle + 2000);
    live[1] = 1'b1;
    if (!packet_done[first]) fail("(d) moved head lost");

    // (e) The port stops being live in the cycle after the offer. The small
    // build grants in the offer cycle, which commits the head to the port.
    // The large build registers the request and would grant in the next
    // cycle, so there the head is not granted and moves to a live port.
    route_stall[5][VC_ADAPTIVE_A] = 1;
    first = add_packet(5, VC_ADAPTIVE_A, 2, 4'b1100, 2);
    repeat (ROUTE_DELAY + 3) step();
    offer(5, VC_ADAPTIVE_A);
    step();
    live[2] = 1'b0;
    step();
    if (route_phase[5][VC_ADAPTIVE_A] == ROUTE_VALID) packet_dest[first] = 6;
    drain(cycle + 2000);
    live[2] = 1'b1;
    if (!packet_done[first]) fail("(e) head lost");
  endtask

  // Each link port stops being live at once in one cycle of 100 on average,
  // for 1 to 40 cycles, under traffic on every VC. The route model routes
  // waiting heads again on the live bits of every cycle. Every packet must
  // leave on its own route or be dropped.
  task automatic test_live_drop();
    int falls;
    int down[NP];
    keep_committed = 1;
    live_model     = 1;
    reroute        = 1;
    drop_rate      = 20;
    for (int n = 0; n < 8000; n++) begin
      int p;
      int v;
      p = $urandom_range(0, NP - 1);
      v = $urandom_range(0, NUM_VCS - 1);
      void'(add_packet(p, v, $urandom_range(0, NP - 1), class_mask(v), $urandom_range(1, 2)));
    end
    for (int o = 0; o < NP; o++) begin
      credit_rate[o] = $urandom_range(30, 100);
      ready_rate[o]  = $urandom_range(70, 100);
    end

    falls = 0;
    for (int o = 0; o < NP; o++) down[o] = 0;
    while (cycle < 60000) begin
      bit busy;
      busy = 0;
      for (int p = 0; p < NP; p++) begin
        for (int v = 0; v < NUM_VCS; v++) if (queue[p][v].size() > 0) busy = 1;
      end
      if (!busy) break;
      for (int o = 1; o < NP; o++) begin
        if (down[o] > 0) begin
          down[o]--;
          if (down[o] == 0) live[o] = 1'b1;
        end else if ($urandom_range(0, 99) == 0) begin
          live[o] = 1'b0;
          down[o] = $urandom_range(1, 40);
          falls++;
        end
      end
      step();
    end
    live = '1;
    drain(cycle + 20000);

    $display("switch_live_drop: %0d falls, %0d offers in a fall cycle, %0d drops, %0d withdrawals",
             falls, fall_offers, live_drops, live_withdraws);
    $display("switch_live_drop: %0d moves, %0d drops with the port live", live_moves, timer_drops);
    if (fall_offers < 80) fail($sformatf("only %0d offers in a fall cycle", fall_offers));
    if (live_drops < 20 || live_withdraws < 10 || live_moves < 10 || timer_drops < 50)
      fail("too few drops, withdrawals or moves");
  endtask

  // A VC0 head that may not send yet must not take the input's picks from a
  // bulk packet streaming beside it: first an unrouted head, then a routed
  // head whose output VC0 has both an owner and a next owner
  task automatic test_waiting_heads();
    int stream;
    int owner;
    rate_port = 3;

    rate_first = -1;
    rate_flits = 0;
    route_stall[1][VC_CONTROL] = 1;
    void'(add_packet(1, VC_CONTROL, 5, 4'b0001, 4));
    stream = add_packet(1, VC_ADAPTIVE_A, 3, 4'b1100, 24);
    while (!packet_done[stream] && cycle < 4000) step();
    $display("FIGURE switch_unrouted_head_stream %0d flits in %0d cycles", rate_flits,
             rate_last - rate_first + 1);
    if (rate_flits != 24 || rate_last - rate_first + 1 != 24)
      fail($sformatf("stream beside an unrouted head took %0d cycles for %0d flits",
                     rate_last - rate_first + 1, rate_flits));
    route_stall[1][VC_CONTROL] = 0;
    drain(cycle + 2000);

    rate_first = -1;
    rate_flits = 0;
    owner = add_packet(4, VC_CONTROL, 5, 4'b0001, 32);
    repeat (3) step();
    void'(add_packet(6, VC_CONTROL, 5, 4'b0001, 4));
    stream = add_packet(1, VC_ADAPTIVE_A, 3, 4'b1100, 24);
    repeat (5) step();
    void'(add_packet(1, VC_CONTROL, 5, 4'b0001, 4));
    while (!packet_done[stream] && cycle < 8000) step();
    $display("FIGURE switch_waiting_head_stream %0d flits in %0d cycles", rate_flits,
             rate_last - rate_first + 1);
    if (packet_done[owner]) fail("VC0 owner ended before the stream, so the case was not set up");
    if (rate_flits != 24 || rate_last - rate_first + 1 != 24)
      fail($sformatf("stream beside a waiting VC0 head took %0d cycles for %0d flits",
                     rate_last - rate_first + 1, rate_flits));
    drain(cycle + 2000);
  endtask

  // Core reset in mid-traffic, then traffic from the first cycle after it
  task automatic test_reset();
    int fresh;
    for (int n = 0; n < 300; n++) begin
      int p;
      int v;
      p = $urandom_range(0, NP - 1);
      v = $urandom_range(0, NUM_VCS - 1);
      void'(add_packet(p, v, $urandom_range(0, NP - 1), class_mask(v), $urandom_range(1, 8)));
    end
    repeat (150) step();
    rst_n = 1'b0;
    repeat (4) step();
    for (int id = 0; id < packet_count; id++) packet_may_cut[id] = 1;
    for (int p = 0; p < NP; p++) begin
      control_owner[p] = -1;
      control_next[p]  = -1;
      for (int v = 0; v < NUM_VCS; v++) begin
        queue[p][v].delete();
        route_phase[p][v] = ROUTE_NONE;
        down_count[p][v]  = 0;
        down_open[p][v]   = -1;
      end
    end
    fresh = packet_count;
    for (int n = 0; n < 200; n++) begin
      int p;
      int v;
      p = $urandom_range(0, NP - 1);
      v = $urandom_range(0, NUM_VCS - 1);
      void'(add_packet(p, v, $urandom_range(0, NP - 1), class_mask(v), $urandom_range(1, 8)));
    end
    for (int p = 0; p < NP; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (queue[p][v].size() > 0) begin
          route_phase[p][v] = ROUTE_VALID;
          packet_start[queue[p][v][0].packet] = cycle;
        end
      end
    end
    rst_n = 1'b1;
    drain(cycle + 20000);
    for (int id = fresh; id < packet_count; id++) begin
      if (!packet_done[id] || packet_cut[id]) fail($sformatf("packet %0d lost after reset", id));
    end
  endtask

  // Route result to transmit queue output for a VC0 head in an idle core. VC
  // allocation with the pick, the output stage and the crossbar take a cycle
  // each.
  task automatic test_latency();
    int id;
    repeat (5) step();
    id = add_packet(4, VC_CONTROL, 6, 4'b0001, 1);
    drain(cycle + 500);
    $display("FIGURE switch_core_head_latency %0d cycles", head_latency);
    if (head_latency != 3)
      fail($sformatf("head took %0d cycles from route to transmit", head_latency));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "switch_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors            = 0;
    cycle             = 0;
    in_reset          = 0;
    corrected_events  = 0;
    vote_pulses       = 0;
    xbar_error_events = 0;
    max_latency       = 0;
    packet_count      = 0;
    rate_port         = -1;
    order_port        = -1;
    rate_first        = -1;
    rate_last         = 0;
    rate_flits        = 0;
    rate_end          = -1;
    rate_gaps         = 0;
    rate_handoffs     = 0;
    refill_gap        = 0;
    reroute           = 0;
    changed_grants    = 0;
    front_abort       = '0;
    load              = '0;
    load_count        = '0;
    live              = '1;
    live_before       = '1;
    dead              = '0;
    keep_committed    = 0;
    live_model        = 0;
    drop_rate         = 0;
    fall_offers       = 0;
    live_drops        = 0;
    live_withdraws    = 0;
    live_moves        = 0;
    timer_drops       = 0;
    for (int p = 0; p < NP; p++) begin
      control_owner[p] = -1;
      control_next[p]  = -1;
      control_wait[p]  = 0;
      credit_rate[p]   = 100;
      ready_rate[p]    = 100;
      for (int v = 0; v < NUM_VCS; v++) begin
        route_phase[p][v] = ROUTE_NONE;
        hold_front[p][v]  = 0;
        route_stall[p][v] = 0;
        drop_next[p][v]   = 0;
        last_pop[p][v]    = -10;
        down_count[p][v]  = 0;
        down_open[p][v]   = -1;
      end
    end
    drive();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    running = 1;

    case (test_name)
      "switch_random":   test_random();
      "switch_rate":     test_rate();
      "switch_handoff":  test_handoff();
      "switch_stream":   test_stream();
      "switch_conflict": test_conflict();
      "switch_age":      test_age();
      "switch_flip":     test_flip();
      "switch_upset":    test_upset();
      "switch_dead":     test_dead();
      "switch_dead_grant": test_dead_grant();
      "switch_abort":    test_abort();
      "switch_abort_apply": test_abort_apply();
      "switch_reroute":  test_reroute();
      "switch_waiting":  test_waiting_heads();
      "switch_grant_cycle": test_grant_cycle();
      "switch_live_drop": test_live_drop();
      "switch_reset":    test_reset();
      "switch_latency":  test_latency();
      default:           fail({"unknown test ", test_name});
    endcase
    finish_checks();
    $display("%s: %0d packets, %0d cycles, longest packet %0d cycles", test_name, packet_count,
             cycle, max_latency);

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
