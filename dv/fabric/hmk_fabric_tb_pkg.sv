// =============================================================================
// hmk_fabric_tb_pkg.sv
// Topology, hop model and scoreboard of the fabric bench
// =============================================================================

package hmk_fabric_tb_pkg;
  import hmk_pkg::*;
  import hmk_top_tb_pkg::*;
  import hmk_top_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Topology
  // ---------------------------------------------------------------------------

  localparam int unsigned ROUTERS = 4;
  localparam int unsigned FC_ROUTER = 0;
  localparam int unsigned FC_PORT = 1;
  localparam int unsigned FC_SLOT = FC_ROUTER * NUM_PORTS + FC_PORT;
  localparam int unsigned ENDPOINT_PORTS = 3;

  // CLONE_DONE of table copy 0
  localparam logic [15:0] TABLE_CLONE_DONE = 16'h028C;

  typedef enum int {
    TOPOLOGY_PAIRS,
    TOPOLOGY_MIXED
  } topology_e;

  topology_e topology;

  // Peer slot of each router port, or -1 where an endpoint is attached
  int peer_slot[BENCH_SLOTS];
  int unsigned endpoint_slots[$];

  function automatic int unsigned slot_of(input int unsigned router, input int unsigned port);
    return router * NUM_PORTS + port;
  endfunction

  function automatic int unsigned router_of(input int unsigned slot);
    return slot / NUM_PORTS;
  endfunction

  function automatic int unsigned port_of(input int unsigned slot);
    return slot % NUM_PORTS;
  endfunction

  function automatic void join_ports(input int unsigned a_router, input int unsigned a_port,
                                     input int unsigned b_router, input int unsigned b_port);
    peer_slot[slot_of(a_router, a_port)] = slot_of(b_router, b_port);
    peer_slot[slot_of(b_router, b_port)] = slot_of(a_router, a_port);
  endfunction

  // Pairs: one endpoint on port 1 and two links to each other router.
  // Mixed: endpoints on ports 1 to 3, two links on pairs (0,1) and (2,3) on
  // ports 4 and 5, and single links on ports 6 and 7.
  function automatic void build_topology(input topology_e kind);
    topology = kind;
    endpoint_slots.delete();
    for (int s = 0; s < BENCH_SLOTS; s++) peer_slot[s] = -1;
    if (kind == TOPOLOGY_PAIRS) begin
      for (int a = 0; a < ROUTERS; a++)
      for (int b = a + 1; b < ROUTERS; b++) begin
        int unsigned a_index;
        int unsigned b_index;
        a_index = b - 1;
        b_index = a;
        join_ports(a, 2 + 2 * a_index, b, 2 + 2 * b_index);
        join_ports(a, 3 + 2 * a_index, b, 3 + 2 * b_index);
      end
      for (int r = 0; r < ROUTERS; r++) endpoint_slots.push_back(slot_of(r, 1));
    end else begin
      join_ports(0, 4, 1, 4);
      join_ports(0, 5, 1, 5);
      join_ports(2, 4, 3, 4);
      join_ports(2, 5, 3, 5);
      join_ports(0, 6, 2, 6);
      join_ports(0, 7, 3, 6);
      join_ports(1, 6, 2, 7);
      join_ports(1, 7, 3, 7);
      for (int r = 0; r < ROUTERS; r++)
      for (int p = 1; p <= 3; p++) endpoint_slots.push_back(slot_of(r, p));
    end
  endfunction

  function automatic bit is_link(input int unsigned slot);
    return peer_slot[slot] >= 0;
  endfunction

  // Link ports of router toward neighbor, lowest first
  function automatic void ports_toward(input int unsigned router, input int unsigned neighbor,
                                       ref int unsigned ports[$]);
    ports.delete();
    for (int p = 1; p < NUM_PORTS; p++)
    if (is_link(slot_of(router, p)) && router_of(peer_slot[slot_of(router, p)]) == neighbor)
      ports.push_back(p);
  endfunction

  function automatic logic [NUM_PORTS-1:0] endpoint_mask(input int unsigned router);
    logic [NUM_PORTS-1:0] mask;
    mask = '0;
    for (int p = 1; p < NUM_PORTS; p++) if (!is_link(slot_of(router, p))) mask[p] = 1'b1;
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Route rows as the flight computer writes them
  // ---------------------------------------------------------------------------

  // Escape routes are direct, one hop down from the root or across the level
  // below it, so the VC1 network has no cycle in this fully connected fabric
  function automatic route_entry_t fabric_entry(input int unsigned router,
                                                input int unsigned dest_slot, input bit nonminimal);
    route_entry_t entry;
    int unsigned  ports [$];
    entry = '0;
    entry.valid = 1'b1;
    if (router_of(dest_slot) == router) begin
      entry.vc0_port = PORT_W'(port_of(dest_slot));
      entry.escape_port = PORT_W'(port_of(dest_slot));
      entry.minimal[port_of(dest_slot)] = 1'b1;
      return entry;
    end
    ports_toward(router, router_of(dest_slot), ports);
    entry.vc0_port = PORT_W'(ports[0]);
    entry.escape_port = PORT_W'(ports[0]);
    foreach (ports[i]) entry.minimal[ports[i]] = 1'b1;
    if (nonminimal)
      for (int p = 1; p < NUM_PORTS; p++)
      if (is_link(slot_of(router, p)) && !entry.minimal[p]) entry.nonminimal[p] = 1'b1;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Epoch history of each router, for the stamp check at ingress
  // ---------------------------------------------------------------------------

  class hmk_fabric_epochs;
    logic            initial_epoch;
    longint unsigned change_start  [$];
    longint unsigned change_end    [$];
    logic            change_value  [$];

    function new();
      initial_epoch = 1'b0;
    endfunction

    // The change lands somewhere between the request and its response
    function void change(input longint unsigned start, input longint unsigned finish,
                         input logic value);
      change_start.push_back(start);
      change_end.push_back(finish);
      change_value.push_back(value);
    endfunction

    // End of the last change, once its response is back
    function void close_change(input longint unsigned finish);
      change_end[change_end.size()-1] = finish;
    endfunction

    // Epochs active at any time in [first, last]
    function bit [1:0] active_between(input longint unsigned first, input longint unsigned last);
      bit              [1:0] seen;
      logic                  current;
      longint unsigned       from;
      seen = '0;
      current = initial_epoch;
      from = 0;
      foreach (change_start[i]) begin
        if (first < change_start[i] && last >= from) seen[current] = 1'b1;
        if (first <= change_end[i] && last >= change_start[i]) begin
          seen[current] = 1'b1;
          seen[change_value[i]] = 1'b1;
        end
        current = change_value[i];
        from = change_end[i];
      end
      if (last >= from) seen[current] = 1'b1;
      return seen;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Packet state along its path
  // ---------------------------------------------------------------------------

  class hmk_fabric_track;
    int unsigned            router;
    int unsigned            arrival_port;
    int unsigned            arrival_vc;
    logic            [31:0] header;
    longint unsigned        arrival_cycle;
    int unsigned            source_slot;
    int unsigned            dest_slot;
    int                     exit_slot;
    bit                     stamped;
    logic                   epoch;
    int unsigned            hops;
    bit                     escaped;
    bit                     misrouted;
    longint unsigned        delivered_cycle;
  endclass

  class hmk_fabric_response;
    int unsigned            tag;
    int unsigned            router;
    logic            [63:0] head;
    bit                     done;
    logic            [63:0] tail;
    longint unsigned        sent_cycle;
    longint unsigned        done_cycle;
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  class hmk_fabric_scoreboard extends hmk_top_scoreboard;
    hmk_top_model       router_model           [    ROUTERS];
    hmk_fabric_epochs   epochs                 [    ROUTERS];
    hmk_fabric_track    track[int unsigned];
    hmk_fabric_response pending[int unsigned];

    // Rows rewritten in place: the row before the write stays legal until the
    // write's response has come back
    route_entry_t       old_half               [    ROUTERS] [      2] [TABLE_ROWS];
    longint unsigned    old_half_until         [    ROUTERS] [      2] [TABLE_ROWS];

    // Framing on every router output and at every endpoint
    bit                 link_open              [BENCH_SLOTS] [NUM_VCS];
    int unsigned        link_open_id           [BENCH_SLOTS] [NUM_VCS];
    bit                 link_open_mgmt         [BENCH_SLOTS] [NUM_VCS];
    int unsigned        link_index             [BENCH_SLOTS] [NUM_VCS];
    bit                 slot_open              [BENCH_SLOTS] [NUM_VCS];
    bit                 slot_open_mgmt         [BENCH_SLOTS] [NUM_VCS];
    hmk_top_packet      slot_packet            [BENCH_SLOTS] [NUM_VCS];
    hmk_fabric_response slot_response          [BENCH_SLOTS] [NUM_VCS];
    int unsigned        slot_index             [BENCH_SLOTS] [NUM_VCS];

    // VC0 order per source and destination endpoint
    longint             last_vc0[int unsigned];

    // Figures
    int unsigned        flits_delivered;
    int unsigned        window_flits;
    bit                 window_open;
    int unsigned        bulk_delivered;
    int unsigned        bulk_escaped;
    int unsigned        bulk_misrouted;
    int unsigned        stamped_expected       [    ROUTERS] [      2] [         2];
    int unsigned        left_expected          [    ROUTERS] [      2] [         2];
    int unsigned        hop_checks;
    int unsigned        rewrite_old_only;
    int unsigned        rewrite_new_only;
    int unsigned        rewrite_either;

    function new();
      super.new();
      for (int r = 0; r < ROUTERS; r++) begin
        router_model[r] = new();
        epochs[r] = new();
        for (int e = 0; e < 2; e++) begin
          for (int row = 0; row < TABLE_ROWS; row++) old_half_until[r][e][row] = 0;
          for (int c = 0; c < 2; c++) begin
            stamped_expected[r][e][c] = 0;
            left_expected[r][e][c] = 0;
          end
        end
      end
      for (int s = 0; s < BENCH_SLOTS; s++)
        for (int v = 0; v < NUM_VCS; v++) begin
          link_open[s][v] = 0;
          slot_open[s][v] = 0;
        end
      flits_delivered = 0;
      window_flits = 0;
      window_open = 0;
      bulk_delivered = 0;
      bulk_escaped = 0;
      bulk_misrouted = 0;
      hop_checks = 0;
      rewrite_old_only = 0;
      rewrite_new_only = 0;
      rewrite_either = 0;
    endfunction

    function void add_data_packet(hmk_top_packet packet, input int unsigned dest_slot);
      hmk_fabric_track state;
      state = new();
      state.router = router_of(packet.source);
      state.arrival_port = port_of(packet.source);
      state.arrival_vc = packet.vc;
      state.header = packet.header();
      state.arrival_cycle = cycle;
      state.source_slot = packet.source;
      state.dest_slot = dest_slot;
      state.exit_slot = -1;
      state.stamped = 0;
      state.hops = 0;
      state.escaped = 0;
      state.misrouted = 0;
      packet.fate = FATE_DELIVER;
      track[packet.id] = state;
      add_packet(packet);
    endfunction

    // -------------------------------------------------------------------------
    // Legal next hops of a table packet, from the reference model
    // -------------------------------------------------------------------------

    function bit legal_on(input int unsigned router, hmk_fabric_track state, input logic epoch,
                          input route_entry_t entry, input int unsigned port, input int unsigned vc,
                          input logic [31:0] header);
      hmk_top_model  model;
      hmk_top_packet probe;
      route_entry_t  saved;
      logic          saved_epoch;
      logic          row_epoch;
      int unsigned   row;
      bit            found;

      model = router_model[router];
      probe = new();
      probe.source = state.arrival_port;
      probe.vc = state.arrival_vc;
      probe.data.push_back({state.header, 32'h0});
      row = state.header[27:16];
      row_epoch = model.edge_port[state.arrival_port] || state.arrival_port == MGMT_PORT ?
          epoch : state.header[H_EPOCH];
      saved = model.half[row_epoch][row];
      saved_epoch = model.active_epoch;
      model.half[row_epoch][row] = entry;
      model.active_epoch = epoch;
      model.predict(probe);
      model.half[row_epoch][row] = saved;
      model.active_epoch = saved_epoch;

      found = 0;
      foreach (probe.legal_port[i])
      if (probe.legal_port[i] == port && probe.legal_vc[i] == vc &&
          probe.legal_header[i] == header &&
          !(vc >= VC_ADAPTIVE_A && port == state.arrival_port))
        found = 1;
      return found;
    endfunction

    function bit legal_hop(hmk_fabric_track state, input int unsigned port, input int unsigned vc,
                           input logic [31:0] header);
      hmk_top_model       model;
      bit           [1:0] epochs_seen;
      bit                 stamping;
      int unsigned        row;

      model = router_model[state.router];
      row = state.header[27:16];
      stamping = model.edge_port[state.arrival_port] || state.arrival_port == MGMT_PORT;
      if (stamping) epochs_seen = epochs[state.router].active_between(state.arrival_cycle, cycle);
      else epochs_seen = 2'b01 << state.header[H_EPOCH];

      if (row >= TABLE_ROWS) return 0;
      for (int e = 0; e < 2; e++) begin
        logic row_epoch;
        bit   rewritten;
        bit   new_legal;
        bit   old_legal;
        if (!epochs_seen[e]) continue;
        row_epoch = stamping ? e[0] : state.header[H_EPOCH];
        rewritten = old_half_until[state.router][row_epoch][row] >= state.arrival_cycle;
        new_legal = legal_on(state.router, state, e[0], model.half[row_epoch][row], port, vc,
                             header);
        old_legal = rewritten && legal_on(
            state.router, state, e[0], old_half[state.router][row_epoch][row], port, vc, header);

        // Lookups that met a write of their row, by the row that allows the hop
        if (rewritten && new_legal && old_legal) rewrite_either++;
        else if (rewritten && new_legal) rewrite_new_only++;
        else if (old_legal) rewrite_old_only++;
        if (new_legal || old_legal) return 1;
      end
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // A flit on the transmit pins of a router
    // -------------------------------------------------------------------------

    function void hop(input int unsigned router, input int unsigned port, input int unsigned vc,
                      input flit_t flit);
      int unsigned            slot;
      hmk_top_packet          packet;
      hmk_fabric_track        state;
      int unsigned            id;
      logic            [31:0] header;

      slot = slot_of(router, port);
      case (flit.kind)
        KIND_HEAD, KIND_SINGLE: begin
          if (link_open[slot][vc])
            fail($sformatf(
                 "router %0d port %0d vc %0d: head %016h inside an open packet",
                 router,
                 port,
                 vc,
                 flit.data
                 ));
          link_open[slot][vc] = flit.kind == KIND_HEAD;
          link_index[slot][vc] = 1;
          header = flit.data[63:32];

          // Requests and responses are checked by their path only
          if (!flit.data[31]) begin
            link_open_mgmt[slot][vc] = 1;
            check_path_hop(router, port, vc, flit);
            return;
          end
          link_open_mgmt[slot][vc] = 0;
          id = flit.data[31:0];
          if (!packets.exists(id) || !track.exists(id)) begin
            fail($sformatf(
                 "router %0d port %0d: head of unknown packet %016h", router, port, flit.data));
            link_open[slot][vc] = 0;
            return;
          end
          packet = packets[id];
          state = track[id];
          link_open_id[slot][vc] = id;
          if (state.router != router)
            fail($sformatf(
                 "%s left router %0d but was last seen entering router %0d",
                 packet.describe(),
                 router,
                 state.router
                 ));
          if (flit.data[31:0] != packet.data[0][31:0])
            fail($sformatf("%s head payload changed at router %0d", packet.describe(), router));
          if (flit.kind != packet.kind_of(0))
            fail($sformatf(
                 "%s head kind %s at router %0d", packet.describe(), flit.kind.name(), router));

          // One epoch at every hop
          if (state.header[H_PATH]) check_path_hop(router, port, vc, flit);
          else if (!legal_hop(state, port, vc, header))
            fail($sformatf(
                 "%s at router %0d port %0d vc %0d header %08h: not legal for arrival port %0d vc %0d header %08h",
                 packet.describe(),
                 router,
                 port,
                 vc,
                 header,
                 state.arrival_port,
                 state.arrival_vc,
                 state.header
                 ));
          hop_checks++;
          if (!state.header[H_PATH]) begin
            if (state.hops == 0) begin
              packet.tx_head_cycle = cycle;
              state.stamped = 1;
              state.epoch = header[H_EPOCH];
              stamped_expected[router][state.epoch][0]++;
              if (packet.vc == VC_CONTROL) stamped_expected[router][state.epoch][1]++;
            end else if (header[H_EPOCH] != state.epoch) begin
              fail($sformatf(
                   "%s epoch changed from %0d to %0d at router %0d",
                   packet.describe(),
                   state.epoch,
                   header[H_EPOCH],
                   router
                   ));
            end
          end
          if (state.arrival_vc >= VC_ADAPTIVE_A && vc == VC_ESCAPE) state.escaped = 1;
          if (header[H_MISROUTE] && !state.header[H_MISROUTE]) state.misrouted = 1;
          state.hops++;

          if (is_link(slot)) begin
            state.router = router_of(peer_slot[slot]);
            state.arrival_port = port_of(peer_slot[slot]);
            state.arrival_vc = vc;
            state.header = header;
            state.arrival_cycle = cycle;
          end else begin
            state.exit_slot = slot;
          end
          if (flit.kind == KIND_SINGLE) link_open[slot][vc] = 0;
        end

        KIND_BODY, KIND_TAIL: begin
          if (!link_open[slot][vc]) begin
            fail($sformatf(
                 "router %0d port %0d vc %0d: %s %016h with no open packet",
                 router,
                 port,
                 vc,
                 flit.kind.name(),
                 flit.data
                 ));
            return;
          end
          if (!link_open_mgmt[slot][vc]) begin
            packet = packets[link_open_id[slot][vc]];
            if (link_index[slot][vc] >= packet.length() ||
                flit.data != packet.data[link_index[slot][vc]])
              fail($sformatf(
                   "router %0d port %0d vc %0d: flit %016h interleaved into %s",
                   router,
                   port,
                   vc,
                   flit.data,
                   packet.describe()
                   ));
            else if (flit.kind != packet.kind_of(link_index[slot][vc]))
              fail($sformatf(
                   "%s flit %0d kind %s at router %0d",
                   packet.describe(),
                   link_index[slot][vc],
                   flit.kind.name(),
                   router
                   ));
          end else if (flit.kind != KIND_TAIL) begin
            fail($sformatf(
                 "router %0d port %0d vc %0d: management packet longer than two flits",
                 router,
                 port,
                 vc
                 ));
          end
          link_index[slot][vc]++;
          if (flit.kind == KIND_TAIL) link_open[slot][vc] = 0;
        end

        KIND_ERROR: begin
          if (!link_open[slot][vc])
            fail($sformatf(
                 "router %0d port %0d vc %0d: error end mark with no open packet", router, port, vc
                 ));
          else if (!link_open_mgmt[slot][vc] && !packets[link_open_id[slot][vc]].at_risk)
            fail($sformatf(
                 "%s cut at router %0d port %0d",
                 packets[link_open_id[slot][vc]].describe(),
                 router,
                 port
                 ));
          link_open[slot][vc] = 0;
        end

        default: ;
      endcase
    endfunction

    // A request or response names no packet, so only the stripped form of its
    // path header is checked
    function void check_path_hop(input int unsigned router, input int unsigned port,
                                 input int unsigned vc, input flit_t flit);
      logic [31:0] header;
      header = flit.data[63:32];
      if (!header[H_PATH] || header[4:0] != 5'd0 || header[27:25] > 3'(PATH_HOPS - 1))
        fail($sformatf(
             "router %0d port %0d vc %0d: path head %016h not stripped", router, port, vc, flit.data
             ));
    endfunction

    // -------------------------------------------------------------------------
    // Endpoint side
    // -------------------------------------------------------------------------

    virtual function void close_open(input int unsigned port);
      for (int v = 0; v < NUM_VCS; v++)
      if (slot_open[port][v]) begin
        fail($sformatf("endpoint slot %0d vc %0d: packet cut by a retrain", port, v));
        slot_open[port][v] = 0;
      end
    endfunction

    virtual function void receive(input int unsigned port, input int unsigned vc,
                                  input flit_t flit);
      hmk_top_packet      packet;
      hmk_fabric_response response;
      int unsigned        slot;
      int unsigned        index;

      slot = port;
      flits_received++;
      last_flit_cycle = cycle;
      case (flit.kind)
        KIND_HEAD, KIND_SINGLE: begin
          if (slot_open[slot][vc])
            fail($sformatf(
                 "endpoint slot %0d vc %0d: head %016h inside an open packet", slot, vc, flit.data
                 ));
          slot_open[slot][vc] = 0;

          // Management response
          if (!flit.data[31]) begin
            if (slot != FC_SLOT)
              fail(
                  $sformatf(
                  "endpoint slot %0d: response %016h away from the flight computer", slot, flit.data
                  ));
            if (!pending.exists(flit.data[27:20]) || pending[flit.data[27:20]].done) begin
              fail($sformatf(
                   "endpoint slot %0d vc %0d: unexpected response head %016h", slot, vc, flit.data
                   ));
              return;
            end
            response = pending[flit.data[27:20]];
            if (flit.data[63:32] != response.head[63:32] || flit.data[31:20] != response.head[31:20]
                || flit.data[15:0] != response.head[15:0])
              fail($sformatf(
                   "response %0d head %016h, expected %016h", response.tag, flit.data, response.head
                   ));
            if (flit.kind != KIND_HEAD)
              fail($sformatf("response %0d is a single flit", response.tag));
            response.head[19:18] = flit.data[19:18];
            slot_open[slot][vc] = flit.kind == KIND_HEAD;
            slot_open_mgmt[slot][vc] = 1;
            slot_response[slot][vc] = response;
            return;
          end

          if (!packets.exists(flit.data[31:0])) begin
            fail($sformatf(
                 "endpoint slot %0d vc %0d: head of unknown packet %016h", slot, vc, flit.data));
            return;
          end
          packet = packets[flit.data[31:0]];
          if (track[packet.id].exit_slot != int'(slot))
            fail($sformatf(
                 "%s reached slot %0d but left the fabric toward slot %0d",
                 packet.describe(),
                 slot,
                 track[packet.id].exit_slot
                 ));
          if (track[packet.id].dest_slot != slot)
            fail($sformatf(
                 "%s reached slot %0d, addressed to slot %0d",
                 packet.describe(),
                 slot,
                 track[packet.id].dest_slot
                 ));
          packet.out_port = slot;
          packet.out_vc = vc;
          slot_open_mgmt[slot][vc] = 0;
          slot_packet[slot][vc] = packet;
          slot_index[slot][vc] = 1;
          count_flit();
          if (flit.kind == KIND_SINGLE) finish(packet, slot);
          else slot_open[slot][vc] = 1;
        end

        KIND_BODY, KIND_TAIL: begin
          if (!slot_open[slot][vc]) begin
            fail($sformatf(
                 "endpoint slot %0d vc %0d: %s %016h with no open packet",
                 slot,
                 vc,
                 flit.kind.name(),
                 flit.data
                 ));
            return;
          end
          if (slot_open_mgmt[slot][vc]) begin
            response = slot_response[slot][vc];
            if (flit.kind != KIND_TAIL)
              fail($sformatf("response %0d longer than two flits", response.tag));
            if (flit.data[63:32] != 32'h0)
              fail($sformatf(
                   "response %0d tail %016h has a non-zero upper half", response.tag, flit.data));
            response.tail = flit.data;
            response.done = 1;
            response.done_cycle = cycle;
            slot_open[slot][vc] = 0;
            return;
          end
          packet = slot_packet[slot][vc];
          index  = slot_index[slot][vc];
          if (index >= packet.length() || flit.data != packet.data[index])
            fail($sformatf(
                 "endpoint slot %0d vc %0d: flit %016h interleaved into %s",
                 slot,
                 vc,
                 flit.data,
                 packet.describe()
                 ));
          slot_index[slot][vc] = index + 1;
          count_flit();
          if (flit.kind == KIND_TAIL) begin
            slot_open[slot][vc] = 0;
            finish(packet, slot);
          end
        end

        KIND_ERROR: begin
          if (!slot_open[slot][vc]) begin
            fail($sformatf("endpoint slot %0d vc %0d: error end mark with no open packet", slot, vc
                 ));
            return;
          end
          slot_open[slot][vc] = 0;
          if (slot_open_mgmt[slot][vc]) begin
            fail($sformatf("response %0d cut", slot_response[slot][vc].tag));
            return;
          end
          packet = slot_packet[slot][vc];
          packet.truncated = 1;
          truncated_count++;
          if (!packet.at_risk) fail($sformatf("%s cut with an error end mark", packet.describe()));
        end

        default:
        fail($sformatf("endpoint slot %0d vc %0d: flit of kind %s", slot, vc, flit.kind.name()));
      endcase
    endfunction

    function void count_flit();
      flits_delivered++;
      if (window_open) window_flits++;
    endfunction

    function void finish(hmk_top_packet packet, input int unsigned slot);
      hmk_fabric_track state;
      int unsigned     key;
      state = track[packet.id];
      packet.delivered++;
      delivered_count++;
      state.delivered_cycle = cycle;
      if (packet.delivered > 1) fail($sformatf("%s delivered twice", packet.describe()));
      if (packet.truncated) fail($sformatf("%s delivered after being cut", packet.describe()));
      if (!state.header[H_PATH] && state.stamped) begin
        left_expected[router_of(slot)][state.epoch][0]++;
        if (packet.vc == VC_CONTROL) left_expected[router_of(slot)][state.epoch][1]++;
      end
      if (packet.vc >= VC_ADAPTIVE_A) begin
        bulk_delivered++;
        if (state.escaped) bulk_escaped++;
        if (state.misrouted) bulk_misrouted++;
      end
      if (packet.vc == VC_CONTROL && packet.vc0_ordered) begin
        key = packet.source * BENCH_SLOTS + slot;
        if (last_vc0.exists(key) && longint'(packet.vc0_sequence) <= last_vc0[key])
          fail($sformatf(
               "%s VC0 order: sequence %0d after %0d from slot %0d to slot %0d",
               packet.describe(),
               packet.vc0_sequence,
               last_vc0[key],
               packet.source,
               slot
               ));
        last_vc0[key] = packet.vc0_sequence;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Flight computer: path-addressed requests from the endpoint at FC_SLOT
  // ---------------------------------------------------------------------------

  class hmk_fabric_host;
    localparam int unsigned RESPONSE_LIMIT = 20000;

    virtual hmk_top_apb_if clock;
    hmk_fabric_scoreboard  fabric;
    int unsigned           next_tag;
    longint unsigned       slowest;

    // Requests and fastest round trip per router, and the closest spacing of
    // two responses to requests posted back to back
    int unsigned           requests      [ROUTERS];
    longint unsigned       fastest       [ROUTERS];
    longint unsigned       closest;

    function new(virtual hmk_top_apb_if clock, hmk_fabric_scoreboard fabric);
      this.clock = clock;
      this.fabric = fabric;
      next_tag = 0;
      slowest  = 0;
      closest  = 64'hFFFF_FFFF_FFFF_FFFF;
      for (int r = 0; r < ROUTERS; r++) begin
        requests[r] = 0;
        fastest[r]  = 64'hFFFF_FFFF_FFFF_FFFF;
      end
    endfunction

    function logic [31:0] route_to(input int unsigned router);
      int unsigned hops [PATH_HOPS];
      int unsigned ports[$];
      for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
      if (router == FC_ROUTER) return path_header(0, hops);
      ports_toward(FC_ROUTER, router, ports);
      hops[0] = ports[0];
      return path_header(1, hops);
    endfunction

    function logic [31:0] route_back(input int unsigned router, output int unsigned count);
      int unsigned hops [PATH_HOPS];
      int unsigned ports[$];
      for (int h = 0; h < PATH_HOPS; h++) hops[h] = 0;
      if (router == FC_ROUTER) begin
        hops[0] = FC_PORT;
        count   = 1;
      end else begin
        ports_toward(router, FC_ROUTER, ports);
        hops[0] = ports[0];
        hops[1] = FC_PORT;
        count   = 2;
      end
      return path_header(count, hops);
    endfunction

    function hmk_fabric_response post(input int unsigned router, input bit write,
                                      input logic [15:0] offset, input logic [31:0] wdata,
                                      input int unsigned vc);
      hmk_top_packet             packet;
      hmk_fabric_response        response;
      logic               [31:0] reply;
      logic               [31:0] stripped;
      logic               [ 3:0] opcode;
      logic               [ 7:0] tag;
      int unsigned               count;

      do begin
        tag = 8'(next_tag);
        next_tag++;
      end while (fabric.pending.exists(tag) && !fabric.pending[tag].done);
      opcode = write ? MSG_OP_WRITE : MSG_OP_READ;
      reply = route_back(router, count);
      stripped = reply;
      for (int h = 0; h < count; h++) stripped = strip_hop(stripped);

      packet = make_packet(FC_SLOT, vc, route_to(router), 2);
      packet.vc0_ordered = 0;
      packet.fate = FATE_MGMT;
      packet.data[0] = {route_to(router), opcode, tag, 4'b0, offset};
      packet.data[1] = {reply, wdata};

      response = new();
      response.tag = tag;
      response.router = router;
      response.head = {stripped, opcode, tag, 4'b0, offset};
      response.done = 0;
      response.sent_cycle = cycle;
      fabric.pending[tag] = response;
      tx_queue[FC_SLOT][vc].push_back(packet);
      requests[router]++;
      return response;
    endfunction

    task wait_response(hmk_fabric_response response, output logic [31:0] data);
      int unsigned waited;
      waited = 0;
      while (!response.done && waited < RESPONSE_LIMIT) begin
        @(posedge clock.clk);
        waited++;
      end
      data = response.tail[31:0];
      if (response.done && response.done_cycle - response.sent_cycle > slowest)
        slowest = response.done_cycle - response.sent_cycle;
      if (response.done && response.done_cycle - response.sent_cycle < fastest[response.router])
        fastest[response.router] = response.done_cycle - response.sent_cycle;
      if (!response.done)
        fail($sformatf(
             "router %0d: no response to request %0d (offset %04h) in %0d cycles",
             response.router,
             response.tag,
             response.head[15:0],
             RESPONSE_LIMIT
             ));
      else if (response.head[19:18] != MSG_STATUS_DONE)
        fail($sformatf(
             "router %0d: request %0d (offset %04h) answered with status %0d",
             response.router,
             response.tag,
             response.head[15:0],
             response.head[19:18]
             ));
    endtask

    task write(input int unsigned router, input logic [15:0] offset, input logic [31:0] data,
               input int unsigned vc = VC_CONTROL);
      logic [31:0] ignored;
      wait_response(post(router, 1, offset, data, vc), ignored);
    endtask

    task read(input int unsigned router, input logic [15:0] offset, output logic [31:0] data,
              input int unsigned vc = VC_CONTROL);
      wait_response(post(router, 0, offset, 0, vc), data);
    endtask

    task read_expect(input int unsigned router, input logic [15:0] offset,
                     input logic [31:0] expected, input string label,
                     input int unsigned vc = VC_CONTROL);
      logic [31:0] data;
      read(router, offset, data, vc);
      if (data !== expected)
        fail($sformatf(
             "router %0d %s: read %04h = %08h, expected %08h", router, label, offset, data, expected
             ));
    endtask

    task wait_live(input int unsigned router, input int unsigned port);
      logic [31:0] status;
      int unsigned tries;
      tries = 0;
      do begin
        read(router, port_reg(port, PORT_STATUS), status);
        tries++;
      end while (!status[PORT_STATUS_LIVE] && tries < 100);
      if (!status[PORT_STATUS_LIVE])
        fail($sformatf("router %0d port %0d not live, status %08h", router, port, status));
    endtask

    // -------------------------------------------------------------------------
    // Table access
    // -------------------------------------------------------------------------

    task table_wait(input int unsigned router, input string label,
                    input int unsigned vc = VC_CONTROL);
      logic [31:0] status;
      int unsigned tries;
      tries = 0;
      do begin
        read(router, TABLE_STATUS, status, vc);
        tries++;
      end while ((status[TABLE_STATUS_BUSY] || !status[TABLE_STATUS_DONE] ||
                  status[TABLE_STATUS_CLONE_ACTIVE]) && tries < 100);
      if (status[TABLE_STATUS_BUSY] || !status[TABLE_STATUS_DONE] ||
          status[TABLE_STATUS_CLONE_ACTIVE])
        fail($sformatf(
             "router %0d %s: table busy after %0d reads, status %08h", router, label, tries, status
             ));
      if (status[TABLE_STATUS_REJECTED])
        fail($sformatf("router %0d %s: table command rejected, status %08h", router, label, status));
    endtask

    // The row registers and command are posted back to back, because the
    // engine serves them in arrival order
    task write_row(input int unsigned router, input int unsigned row, input int unsigned epoch,
                   input route_entry_t entry, input int unsigned vc = VC_CONTROL);
      hmk_fabric_response        responses[$];
      logic               [31:0] ignored;
      hmk_top_model              model;
      model = fabric.router_model[router];
      responses.push_back(post(router, 1, TABLE_ROW,
                               (32'(epoch) << TABLE_ROW_EPOCH_BIT) | 32'(row), vc));
      responses.push_back(post(router, 1, TABLE_ENTRY,
                               (32'(entry.valid) << TABLE_ENTRY_VALID_BIT) |
                               (32'(entry.escape_port) << TABLE_ENTRY_ESCAPE_LSB) |
                               32'(entry.vc0_port), vc));
      responses.push_back(post(router, 1, TABLE_MINIMAL, 32'(entry.minimal), vc));
      responses.push_back(post(router, 1, TABLE_NONMINIMAL, 32'(entry.nonminimal), vc));
      responses.push_back(post(router, 1, TABLE_CMD, TABLE_CMD_WRITE, vc));
      fabric.old_half[router][epoch][row] = model.half[epoch][row];
      fabric.old_half_until[router][epoch][row] = 64'hFFFF_FFFF_FFFF_FFFF;
      model.half[epoch][row] = entry;
      foreach (responses[i]) wait_response(responses[i], ignored);
      for (int i = 1; i < responses.size(); i++)
      if (responses[i].done && responses[i-1].done &&
          responses[i].done_cycle - responses[i-1].done_cycle < closest)
        closest = responses[i].done_cycle - responses[i-1].done_cycle;
      table_wait(router, $sformatf("row %0d epoch %0d", row, epoch), vc);
      if (model.programmed[epoch][row]) fabric.old_half_until[router][epoch][row] = cycle;
      else fabric.old_half_until[router][epoch][row] = 0;
      model.programmed[epoch][row] = 1;
    endtask

    task clone_wait(input int unsigned router, input int unsigned clones);
      logic [31:0] status;
      int unsigned tries;
      tries = 0;
      do begin
        read(router, TABLE_STATUS, status);
        tries++;
      end while ((status[TABLE_STATUS_BUSY] || status[TABLE_STATUS_CLONE_ACTIVE]) && tries < 200);
      if (status[TABLE_STATUS_BUSY] || status[TABLE_STATUS_CLONE_ACTIVE] ||
          status[TABLE_STATUS_REJECTED])
        fail($sformatf(
             "router %0d: clone walk not finished after %0d reads, status %08h",
             router,
             tries,
             status
             ));
      read_expect(router, TABLE_CLONE_DONE, clones, "CLONE_DONE");
    endtask
  endclass

endpackage
