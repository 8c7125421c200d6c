// =============================================================================
// tb_xbar_hier.sv
// Hierarchical crossbar against a transaction model
// =============================================================================

module tb_xbar_hier;
  import hmk_pkg::*;

  localparam int unsigned COLUMNS = NUM_PORTS / GROUP_SIZE;
  localparam int unsigned ROWS = NUM_PORTS / GROUP_SIZE;
  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_VC0 = 0;
  localparam int unsigned LANE_BULK = 1;
  localparam int unsigned BUFFER_SLOTS = 4;
  localparam int unsigned LANE_DEPTH = 4;
  localparam int unsigned FIRST_OUT_DELAY = 3;
  localparam int unsigned VC0_LATENCY_LIMIT = 12;
  localparam int unsigned MAX_ERRORS_SHOWN = 40;
  localparam int unsigned HANDOFF_IDLE_LIMIT = 1;

  // ---------------------------------------------------------------------------
  // Packets
  // ---------------------------------------------------------------------------

  class xh_packet;
    int unsigned     id;
    int unsigned     in_port;
    int unsigned     in_vc;
    int unsigned     out_port;
    int unsigned     out_vc;
    bit              escape;
    bit              cut;
    bit              hold_launch;
    bit              aborted;
    xbar_word_t      words          [$];
    longint unsigned launch_cycle   [$];
    int unsigned     launched;
    int unsigned     delivered;
    bit              granted;
    longint unsigned grant_cycle;
    longint unsigned front_cycle;
    bit              released;
    longint unsigned created;
    longint unsigned release_cycle;
    longint unsigned first_out_cycle;
    longint unsigned done_cycle;

    function int unsigned length();
      return words.size();
    endfunction

    function string describe();
      return $sformatf(
          "packet %0d (in %0d vc %0d, out %0d vc %0d, %0d flits)",
          id,
          in_port,
          in_vc,
          out_port,
          out_vc,
          words.size()
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  int unsigned     error_count;
  string           first_error;
  string           test_name;
  int unsigned     seed;

  function automatic void fail(input string message);
    if (error_count == 0) first_error = message;
    if (error_count < MAX_ERRORS_SHOWN) $display("ERROR %0d: %s", cycle, message);
    error_count++;
  endfunction

  // Traffic settings of the running test
  int unsigned reserved;
  bit          next_enabled;
  int unsigned pool;
  int unsigned launch_gap_percent;
  int unsigned lane_stall_percent[NUM_PORTS];
  int unsigned return_percent;
  bit          credit_block[NUM_PORTS][NUM_VCS];
  bit          lane_block[NUM_PORTS][LANES];

  xh_packet        pending     [NUM_PORTS][NUM_VCS][$];
  xh_packet        owner       [NUM_PORTS][NUM_VCS];
  xh_packet        next_owner  [NUM_PORTS][NUM_VCS];
  xh_packet        out_order   [NUM_PORTS][NUM_VCS][$];
  xh_packet        all_packets [$];
  int unsigned     next_id;

  // Buffers of a subswitch input are numbered like the VCs
  int              credits     [NUM_PORTS][COLUMNS][NUM_VCS];
  xh_packet        claim       [NUM_PORTS][COLUMNS][NUM_VCS];
  int              spent       [NUM_PORTS][NUM_VCS];
  int unsigned     spends      [NUM_PORTS][NUM_VCS];
  int unsigned     given       [NUM_PORTS][NUM_VCS];
  int unsigned     paid_flits  [NUM_PORTS][NUM_VCS];
  bit              lane_paid   [NUM_PORTS][LANES][$];
  longint unsigned dead_seen   [NUM_PORTS];
  int unsigned     held        [NUM_PORTS][NUM_VCS];
  xbar_word_t      lane        [NUM_PORTS][LANES][$];
  int unsigned     out_flits   [NUM_PORTS];
  int unsigned     vc0_worst;

  // Input and allocation rules of the bench model, varied by xbar_uniform
  bit              round_robin;
  int unsigned     bulk_limit;
  int unsigned     lookahead;
  int unsigned     grant_delay;
  int unsigned     route_delay;
  int unsigned     rotation    [NUM_PORTS];
  int unsigned     idle_unallocated;
  int unsigned     idle_buffers_full;
  // Forced upsets and the repairs seen
  int unsigned     repair_pulses;
  int unsigned     words_restored;
  xbar_word_t      upset_good  [$];
  xbar_word_t      upset_bad   [$];

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------

  logic       [NUM_PORTS-1:0]                              launch_valid;
  xbar_word_t [NUM_PORTS-1:0]                              launch_word;
  logic       [NUM_PORTS-1:0][     VC_W-1:0]               launch_in_vc;
  logic       [NUM_PORTS-1:0][   PORT_W-1:0]               launch_port;
  logic       [NUM_PORTS-1:0][     VC_W-1:0]               launch_out_vc;
  logic       [NUM_PORTS-1:0]                              launch_start;
  logic       [NUM_PORTS-1:0]                              launch_end;
  logic       [NUM_PORTS-1:0]                              launch_error;
  logic       [NUM_PORTS-1:0][  COLUMNS-1:0][NUM_VCS-1:0]  slot_free;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]               available;
  logic       [NUM_PORTS-1:0]                              dead;
  logic       [NUM_PORTS-1:0][    LANES-1:0]               room;
  logic       [NUM_PORTS-1:0]                              spend;
  logic       [NUM_PORTS-1:0][     VC_W-1:0]               spend_vc;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]               banked;
  logic       [NUM_PORTS-1:0]                              give_back;
  logic       [NUM_PORTS-1:0][     VC_W-1:0]               give_back_vc;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]               vc_busy;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][  PORT_W-1:0] vc_owner;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0]               vc_next_valid;
  logic       [NUM_PORTS-1:0][  NUM_VCS-1:0][  PORT_W-1:0] vc_next;
  logic       [NUM_PORTS-1:0]                              coming;
  logic       [NUM_PORTS-1:0]                              out_valid;
  xbar_word_t [NUM_PORTS-1:0]                              out_word;
  logic       [NUM_PORTS-1:0]                              out_paid;
  logic       [NUM_PORTS-1:0]                              release_valid;
  logic       [NUM_PORTS-1:0][     VC_W-1:0]               release_vc;
  logic                                                    corrected;

  hmk_xbar_hier dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch_valid (launch_valid),
      .launch_word  (launch_word),
      .launch_in_vc (launch_in_vc),
      .launch_port  (launch_port),
      .launch_out_vc(launch_out_vc),
      .launch_start (launch_start),
      .launch_end   (launch_end),
      .launch_error (launch_error),
      .slot_free    (slot_free),
      .available    (available),
      .dead         (dead),
      .room         (room),
      .spend        (spend),
      .spend_vc     (spend_vc),
      .banked       (banked),
      .give_back    (give_back),
      .give_back_vc (give_back_vc),
      .vc_busy      (vc_busy),
      .vc_owner     (vc_owner),
      .vc_next_valid(vc_next_valid),
      .vc_next      (vc_next),
      .coming       (coming),
      .out_valid    (out_valid),
      .out_word     (out_word),
      .out_paid     (out_paid),
      .release_valid(release_valid),
      .release_vc   (release_vc),
      .corrected    (corrected)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Packet construction
  // ---------------------------------------------------------------------------

  function automatic kind_e kind_of(input int unsigned index, input int unsigned length,
                                    input bit cut);
    if (cut && index == length - 1) return KIND_ERROR;
    if (length == 1) return KIND_SINGLE;
    if (index == 0) return KIND_HEAD;
    if (index == length - 1) return KIND_TAIL;
    return KIND_BODY;
  endfunction

  // The crossbar steers on the sideband and never decodes the codeword, so
  // the check bits carry random data here and must come out unchanged
  function automatic xh_packet make_packet(input int unsigned in_port, input int unsigned in_vc,
                                           input int unsigned out_port, input bit escape,
                                           input int unsigned length, input bit cut);
    xh_packet   packet;
    xbar_word_t word;
    packet = new();
    packet.id = next_id++;
    packet.in_port = in_port;
    packet.in_vc = in_vc;
    packet.out_port = out_port;
    packet.escape = escape;
    packet.cut = cut;
    packet.created = cycle;
    for (int i = 0; i < length; i++) begin
      word = '0;
      word.check = XBAR_CHECK_W'({$urandom, $urandom});
      word.flit.rewrite = 4'($urandom);
      word.flit.port = PORT_W'(out_port);
      word.flit.index = INDEX_W'(i);
      word.flit.flit.kind = kind_of(i, length, cut);
      word.flit.flit.data = {packet.id, 8'(i), 24'($urandom)};
      packet.words.push_back(word);
    end
    all_packets.push_back(packet);
    pending[in_port][in_vc].push_back(packet);
    return packet;
  endfunction

  function automatic int unsigned random_length();
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < 25) return 1;
    if (roll < 60) return 2 + $urandom % 7;
    return 9 + $urandom % 24;
  endfunction

  // ---------------------------------------------------------------------------
  // Downstream credit rule
  // ---------------------------------------------------------------------------

  function automatic bit rule_allows(input int unsigned port, input int unsigned vc);
    int unsigned excess;
    if (spent[port][vc] < reserved) return 1'b1;
    excess = 0;
    for (int v = 0; v < NUM_VCS; v++) if (spent[port][v] > reserved) excess += spent[port][v] - reserved;
    return excess < pool;
  endfunction

  function automatic bit buffer_within_rule(input int unsigned port);
    int unsigned excess;
    excess = 0;
    for (int v = 0; v < NUM_VCS; v++) if (held[port][v] > reserved) excess += held[port][v] - reserved;
    return excess <= pool;
  endfunction

  // ---------------------------------------------------------------------------
  // Outputs of the unit, as seen at the end of each cycle
  // ---------------------------------------------------------------------------

  task automatic observe();
    if (corrected) repair_pulses++;

    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < COLUMNS; c++)
        for (int v = 0; v < NUM_VCS; v++)
        if (slot_free[p][c][v]) begin
          if (credits[p][c][v] >= BUFFER_SLOTS)
            fail($sformatf("slot of input %0d column %0d vc %0d freed with none in use", p, c, v));
          else credits[p][c][v]++;
        end

    for (int o = 0; o < NUM_PORTS; o++) begin
      if (spend[o]) begin
        if (!available[o][spend_vc[o]])
          fail($sformatf("credit of port %0d vc %0d drawn while none was available", o, spend_vc[o]));
        spent[o][spend_vc[o]]++;
        spends[o][spend_vc[o]]++;
      end
      if (give_back[o]) begin
        if (spends[o][give_back_vc[o]] <= given[o][give_back_vc[o]] + paid_flits[o][give_back_vc[o]])
          fail($sformatf("port %0d vc %0d gave back a credit it did not hold", o, give_back_vc[o]));
        else begin
          spent[o][give_back_vc[o]]--;
          given[o][give_back_vc[o]]++;
        end
      end
      if (dead[o]) dead_seen[o] = cycle;
      if (out_valid[o]) observe_flit(o, out_word[o], out_paid[o]);
      if (release_valid[o]) observe_release(o, release_vc[o]);
    end
  endtask

  task automatic observe_release(input int unsigned port, input int unsigned vc);
    xh_packet packet;
    packet = owner[port][vc];
    if (packet == null) begin
      fail($sformatf("release of port %0d vc %0d, which has no owner", port, vc));
      return;
    end
    if (packet.launched != packet.length())
      fail($sformatf("%s released with %0d flits launched", packet.describe(), packet.launched));
    if (packet.delivered != packet.length() - 1)
      fail($sformatf(
           "%s released with %0d flits out, expected all but the last",
           packet.describe(),
           packet.delivered
           ));
    packet.released = 1;
    packet.release_cycle = cycle;
    owner[port][vc] = next_owner[port][vc];
    next_owner[port][vc] = null;
  endtask

  task automatic observe_flit(input int unsigned port, input xbar_word_t word, input bit paid);
    xh_packet    packet;
    int unsigned vc;
    int unsigned lane_index;

    // A word that took a forced flip on its way is expected with that one
    // bit wrong, once, and is checked as the word it was before the flip
    foreach (upset_bad[i])
    if (word === upset_bad[i]) begin
      word = upset_good[i];
      upset_bad.delete(i);
      upset_good.delete(i);
      words_restored++;
      break;
    end

    vc = word.flit.vc;
    lane_index = (vc == VC_CONTROL) ? LANE_VC0 : LANE_BULK;
    if (lane[port][lane_index].size() >= LANE_DEPTH)
      fail($sformatf("port %0d lane %0d taken a flit with no room", port, lane_index));
    if (word.flit.port != PORT_W'(port))
      fail($sformatf("flit for port %0d came out of port %0d", word.flit.port, port));
    if (out_order[port][vc].size() == 0) begin
      fail($sformatf("port %0d vc %0d: flit %016h of no granted packet", port, vc,
                     word.flit.flit.data));
      return;
    end

    packet = out_order[port][vc][0];
    if (packet.delivered >= packet.launched) begin
      fail($sformatf("%s: flit %016h out before it was launched", packet.describe(),
                     word.flit.flit.data));
      return;
    end
    if (word !== packet.words[packet.delivered])
      fail($sformatf(
           "port %0d vc %0d: flit %016h out, expected flit %0d of %s (%016h)",
           port,
           vc,
           word.flit.flit.data,
           packet.delivered,
           packet.describe(),
           packet.words[packet.delivered].flit.flit.data
           ));
    if (vc == VC_CONTROL) begin
      longint unsigned latency;
      latency = cycle - packet.launch_cycle[packet.delivered];
      if (latency > vc0_worst) vc0_worst = int'(latency);
    end
    if (cycle < packet.launch_cycle[packet.delivered] + FIRST_OUT_DELAY)
      fail($sformatf("%s flit %0d out %0d cycles after launch", packet.describe(),
                     packet.delivered, cycle - packet.launch_cycle[packet.delivered]));

    // Every flit spends one credit, except a flit of the owner to a dead port
    if (!paid && cycle > dead_seen[port] + 8)
      fail($sformatf("%s: flit %0d passed without a credit to a live port", packet.describe(),
                     packet.delivered));
    if (packet != owner[port][vc] && !(packet.delivered == packet.length() - 1 && packet.released))
      fail($sformatf("%s: flit %0d out while the packet does not own vc %0d", packet.describe(),
                     packet.delivered, vc));
    if (paid) begin
      paid_flits[port][vc]++;
      if (paid_flits[port][vc] + given[port][vc] > spends[port][vc])
        fail($sformatf(
             "port %0d vc %0d: %0d flits out and %0d given back on %0d credits drawn",
             port,
             vc,
             paid_flits[port][vc],
             given[port][vc],
             spends[port][vc]
             ));
    end
    lane[port][lane_index].push_back(word);
    lane_paid[port][lane_index].push_back(paid);
    out_flits[port]++;
    if (packet.delivered == 0) packet.first_out_cycle = cycle;
    packet.delivered++;

    if (packet.delivered == packet.length()) begin
      if (!packet.released || packet.release_cycle + 1 != cycle)
        fail($sformatf("%s: last flit out without a release in the cycle before", packet.describe()));
      packet.done_cycle = cycle;
      void'(out_order[port][vc].pop_front());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output queue and downstream buffer
  // ---------------------------------------------------------------------------

  task automatic step_downstream();
    for (int o = 0; o < NUM_PORTS; o++) begin
      xbar_word_t  word;
      int unsigned vc;
      int          pick;

      // VC0 lane first, one flit per cycle onto the link
      pick = -1;
      if (lane[o][LANE_VC0].size() != 0) pick = LANE_VC0;
      else if (lane[o][LANE_BULK].size() != 0) pick = LANE_BULK;
      if (pick >= 0 && ($urandom % 100) >= lane_stall_percent[o] && !lane_block[o][pick]) begin
        word = lane[o][pick].pop_front();
        vc = word.flit.vc;
        if (dead[o]) begin
          if (lane_paid[o][pick].pop_front()) spent[o][vc]--;
        end else begin
          void'(lane_paid[o][pick].pop_front());
          held[o][vc]++;
          if (!buffer_within_rule(o) || held[o][vc] > reserved + pool)
            fail($sformatf(
                 "port %0d: downstream buffer overflow, vc %0d holds %0d",
                 o,
                 vc,
                 held[o][vc]
                 ));
        end
      end

      // One credit back per cycle
      if (($urandom % 100) < return_percent) begin
        int unsigned start;
        start = $urandom % NUM_VCS;
        for (int k = 0; k < NUM_VCS; k++) begin
          int unsigned v;
          v = (start + k) % NUM_VCS;
          if (held[o][v] != 0 && !credit_block[o][v]) begin
            held[o][v]--;
            if (spent[o][v] == 0) fail($sformatf("port %0d vc %0d: credit back with none spent", o, v));
            else spent[o][v]--;
            break;
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // VC allocation
  // ---------------------------------------------------------------------------

  // A packet given VC1 uses buffer 1, every other one the buffer of its input VC
  function automatic int unsigned buffer_of(input xh_packet packet, input int unsigned vc);
    return (vc == VC_ESCAPE) ? VC_ESCAPE : packet.in_vc;
  endfunction

  // A head asking for VC0 or VC1 needs its buffer empty and unclaimed
  function automatic bit buffer_ready(input xh_packet packet, input int unsigned vc);
    int unsigned column;
    int unsigned buffer;
    if (vc != VC_CONTROL && vc != VC_ESCAPE) return 1'b1;
    column = packet.out_port / GROUP_SIZE;
    buffer = buffer_of(packet, vc);
    return credits[packet.in_port][column][buffer] == BUFFER_SLOTS &&
        claim[packet.in_port][column][buffer] == null;
  endfunction

  function automatic int unsigned bulk_records(input int unsigned in_port);
    int unsigned count;
    count = 0;
    for (int v = VC_ESCAPE; v < NUM_VCS; v++)
    if (pending[in_port][v].size() != 0 && pending[in_port][v][0].granted) count++;
    return count;
  endfunction

  function automatic bit wants(input xh_packet packet, input int unsigned port,
                               input int unsigned vc);
    if (packet.granted || packet.out_port != port) return 1'b0;
    if (packet.in_vc != VC_CONTROL && bulk_records(packet.in_port) >= bulk_limit) return 1'b0;
    if (packet.in_vc == VC_CONTROL) return vc == VC_CONTROL;
    if (packet.in_vc == VC_ESCAPE || packet.escape) return vc == VC_ESCAPE;
    return vc == VC_ADAPTIVE_A || vc == VC_ADAPTIVE_B;
  endfunction

  // One grant per output per cycle, oldest request first; a VC released in
  // this cycle is not given out before the next one. VC0 and VC1 take a next
  // owner while they are busy, which owns the VC from the cycle after the
  // release of the owner. A lookahead above one lets a bulk VC whose front is
  // not granted offer its first packets, and the one granted moves to the front.
  task automatic allocate(input bit released[NUM_PORTS][NUM_VCS]);
    for (int o = 0; o < NUM_PORTS; o++) begin
      xh_packet best;
      int       best_vc;
      best = null;
      best_vc = -1;
      if (dead[o]) continue;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (released[o][v]) continue;
        if (owner[o][v] != null &&
            (next_owner[o][v] != null || (v != VC_CONTROL && v != VC_ESCAPE) || !next_enabled))
          continue;
        for (int p = 0; p < NUM_PORTS; p++)
          for (int iv = 0; iv < NUM_VCS; iv++) begin
            int unsigned offered;
            if (pending[p][iv].size() == 0) continue;
            offered = (iv == VC_CONTROL || pending[p][iv][0].granted) ? 1 : lookahead;
            for (int k = 0; k < offered && k < pending[p][iv].size(); k++) begin
              xh_packet front;
              front = pending[p][iv][k];
              if (front.front_cycle == 0) front.front_cycle = cycle;
              if (cycle < front.front_cycle + route_delay) continue;
              if (!wants(front, o, v) || !buffer_ready(front, v)) continue;
              if (best == null || front.created < best.created ||
                  (front.created == best.created && front.id < best.id)) begin
                best = front;
                best_vc = v;
              end
            end
          end
      end
      if (best != null) begin
        if (pending[best.in_port][best.in_vc][0] != best) begin
          foreach (pending[best.in_port][best.in_vc][i])
          if (pending[best.in_port][best.in_vc][i] == best) begin
            pending[best.in_port][best.in_vc].delete(i);
            break;
          end
          pending[best.in_port][best.in_vc].push_front(best);
        end
        best.granted = 1;
        best.grant_cycle = cycle;
        best.out_vc = best_vc;
        foreach (best.words[i]) best.words[i].flit.vc = VC_W'(best_vc);
        if (owner[o][best_vc] == null) owner[o][best_vc] = best;
        else next_owner[o][best_vc] = best;
        out_order[o][best_vc].push_back(best);
        if (best_vc == VC_CONTROL || best_vc == VC_ESCAPE)
          claim[best.in_port][o / GROUP_SIZE][buffer_of(best, best_vc)] = best;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------

  task automatic launch();
    for (int p = 0; p < NUM_PORTS; p++) begin
      xh_packet    best;
      int          best_vc;
      int unsigned column;
      int unsigned buffer;
      launch_valid[p] <= 1'b0;
      if (($urandom % 100) < launch_gap_percent) continue;
      best = null;
      best_vc = -1;
      for (int v = 0; v < NUM_VCS; v++) begin
        xh_packet front;
        if (pending[p][v].size() == 0) continue;
        front = pending[p][v][0];
        if (!front.granted || front.launched == front.length() || front.hold_launch) continue;
        if (cycle < front.grant_cycle + grant_delay) continue;
        if (dead[front.out_port] && !(front.cut && front.launched == front.length() - 1)) continue;
        column = front.out_port / GROUP_SIZE;
        if (credits[p][column][buffer_of(front, front.out_vc)] <= 0) continue;
        if (best == null || (v == VC_CONTROL)) begin
          best = front;
          best_vc = v;
        end else if (best_vc != VC_CONTROL) begin
          if (round_robin ? ((v + NUM_VCS - rotation[p]) % NUM_VCS <
                             (best_vc + NUM_VCS - rotation[p]) % NUM_VCS) :
              (front.created < best.created)) begin
            best = front;
            best_vc = v;
          end
        end
      end
      if (best == null) begin
        if (bulk_records(p) != 0) idle_buffers_full++;
        else idle_unallocated++;
        continue;
      end
      if (best_vc != VC_CONTROL) rotation[p] = (best_vc + 1) % NUM_VCS;

      column = best.out_port / GROUP_SIZE;
      buffer = buffer_of(best, best.out_vc);
      credits[p][column][buffer]--;
      launch_valid[p] <= 1'b1;
      launch_word[p] <= best.words[best.launched];
      launch_in_vc[p] <= VC_W'(buffer);
      launch_port[p] <= PORT_W'(best.out_port);
      launch_out_vc[p] <= VC_W'(best.out_vc);
      launch_start[p] <= best.launched == 0;
      launch_end[p] <= best.launched == best.length() - 1;
      launch_error[p] <= best.cut && best.launched == best.length() - 1;
      best.launch_cycle.push_back(cycle + 1);
      best.launched++;
      if (best.launched == best.length()) begin
        void'(pending[p][best_vc].pop_front());
        if (claim[p][column][buffer] == best) claim[p][column][buffer] = null;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  bit running;

  always @(posedge clk) begin
    bit released[NUM_PORTS][NUM_VCS];
    cycle <= cycle + 1;
    if (running) begin
      for (int o = 0; o < NUM_PORTS; o++)
        for (int v = 0; v < NUM_VCS; v++) released[o][v] = release_valid[o] && release_vc[o] == v;
      observe();
      step_downstream();
      allocate(released);
      launch();
      for (int o = 0; o < NUM_PORTS; o++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          available[o][v] <= !credit_block[o][v] && !dead[o] && rule_allows(o, v);
          vc_busy[o][v] <= owner[o][v] != null;
          vc_owner[o][v] <= (owner[o][v] != null) ? PORT_W'(owner[o][v].in_port) : '0;
          vc_next_valid[o][v] <= next_owner[o][v] != null;
          vc_next[o][v] <= (next_owner[o][v] != null) ? PORT_W'(next_owner[o][v].in_port) : '0;
        end
        for (int l = 0; l < LANES; l++)
          room[o][l] <= !lane_block[o][l] && lane[o][l].size() + 2 <= LANE_DEPTH;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int unsigned undelivered();
    int unsigned count;
    count = 0;
    foreach (all_packets[i])
    if (!all_packets[i].aborted && all_packets[i].delivered != all_packets[i].length()) count++;
    return count;
  endfunction

  function automatic int unsigned downstream_held();
    int unsigned count;
    count = 0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int v = 0; v < NUM_VCS; v++) count += held[o][v];
      for (int l = 0; l < LANES; l++) count += lane[o][l].size();
    end
    return count;
  endfunction

  task automatic drain(input string label, input int unsigned limit);
    int unsigned waited;
    for (int o = 0; o < NUM_PORTS; o++) begin
      lane_stall_percent[o] = 0;
      for (int v = 0; v < NUM_VCS; v++) credit_block[o][v] = 0;
      for (int l = 0; l < LANES; l++) lane_block[o][l] = 0;
    end
    launch_gap_percent = 0;
    return_percent = 100;
    waited = 0;
    while (undelivered() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    while (downstream_held() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(40);
    if (undelivered() != 0) begin
      int unsigned shown;
      shown = 0;
      fail($sformatf("%s: %0d packets not delivered after %0d cycles", label, undelivered(), limit));
      foreach (all_packets[i])
      if (all_packets[i].delivered != all_packets[i].length() && shown++ < 8)
        $display("NOTE  stuck %s: %0d launched, %0d out, granted %0d", all_packets[i].describe(),
                 all_packets[i].launched, all_packets[i].delivered, all_packets[i].granted);
    end
  endtask

  // Every buffer slot back, every credit either used or kept idle at the assigner
  task automatic check_rest(input string label);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < COLUMNS; c++)
        for (int v = 0; v < NUM_VCS; v++)
        if (credits[p][c][v] != BUFFER_SLOTS)
          fail($sformatf("%s: input %0d column %0d vc %0d has %0d of %0d slots back", label, p, c, v,
                         credits[p][c][v], BUFFER_SLOTS));
    for (int o = 0; o < NUM_PORTS; o++)
      for (int v = 0; v < NUM_VCS; v++) begin
        if (owner[o][v] != null) fail($sformatf("%s: port %0d vc %0d still owned", label, o, v));
        if (spends[o][v] != paid_flits[o][v] + given[o][v])
          fail($sformatf(
               "%s: port %0d vc %0d drew %0d credits for %0d flits and gave %0d back",
               label,
               o,
               v,
               spends[o][v],
               paid_flits[o][v],
               given[o][v]
               ));
        if (held[o][v] != 0) fail($sformatf("%s: port %0d vc %0d holds %0d at rest", label, o, v, held[o][v]));
      end
  endtask

  task automatic finish_test();
    $display("NOTE  %s ends after %0d cycles", test_name, cycle);
    if (error_count == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s (%0d errors)", test_name, first_error, error_count);
      $fatal(1, "failed");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Forced upsets
  // ---------------------------------------------------------------------------

  // Groups of the state-group table. The first twelve sit in a subswitch and
  // the rest at an output. Voted groups take a flip in one copy, the others
  // a flip in one bit of the register or of a word in use.
  localparam int unsigned UPSET_BUS = 0;
  localparam int unsigned UPSET_BUFFER = 1;
  localparam int unsigned UPSET_SLOT_FREE = 2;
  localparam int unsigned UPSET_TRANSFER = 3;
  localparam int unsigned UPSET_HOLD = 4;
  localparam int unsigned UPSET_REPORT = 5;
  localparam int unsigned UPSET_OUT = 6;
  localparam int unsigned UPSET_ORDER = 7;
  localparam int unsigned UPSET_AGE = 8;
  localparam int unsigned UPSET_BUS_WORD = 9;
  localparam int unsigned UPSET_SLOT_WORD = 10;
  localparam int unsigned UPSET_OUT_WORD = 11;
  localparam int unsigned UPSET_COLUMN_VALID = 12;
  localparam int unsigned UPSET_COLUMN_PAID = 13;
  localparam int unsigned UPSET_ASSIGN_STATE = 14;
  localparam int unsigned UPSET_ASSIGN_WIRE = 15;
  localparam int unsigned UPSET_POINTER = 16;
  localparam int unsigned UPSET_COLUMN_WORD = 17;
  localparam int unsigned UPSET_GROUPS = 18;
  localparam int unsigned UPSET_FIRST_OUTPUT = UPSET_COLUMN_VALID;

  localparam string UPSET_NAMES[UPSET_GROUPS] = '{
      "row-bus sideband",
      "buffer pointers, counts and tags",
      "slot_free report",
      "output-stage grants",
      "holders and tags",
      "spent, tail and returned reports",
      "output register control",
      "order matrix, tie pointer, front marks",
      "coarse age fields and age counter",
      "row-bus word",
      "buffer slot word",
      "output register word",
      "column register valid",
      "column register paid",
      "assigner state",
      "assign, tag and recall wires",
      "column and draw pointers",
      "column register word"
  };

  function automatic bit upset_voted(input int unsigned group);
    return !(group inside {UPSET_ORDER, UPSET_AGE, UPSET_BUS_WORD, UPSET_SLOT_WORD,
                           UPSET_OUT_WORD, UPSET_POINTER, UPSET_COLUMN_WORD});
  endfunction

  function automatic bit upset_word(input int unsigned group);
    return group inside {UPSET_BUS_WORD, UPSET_SLOT_WORD, UPSET_OUT_WORD, UPSET_COLUMN_WORD};
  endfunction

  // A word flipped once is not flipped again, because two flips in one word
  // make an error the output check cannot correct
  function automatic bit upset_taken(input xbar_word_t word);
    foreach (upset_bad[i]) if (word === upset_bad[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic xbar_word_t upset_flip_word(input xbar_word_t word);
    xbar_word_t  bad;
    int unsigned bit_index;
    bad = word;
    bit_index = $urandom % $bits(xbar_word_t);
    bad[bit_index] = ~bad[bit_index];
    upset_good.push_back(word);
    upset_bad.push_back(bad);
    return bad;
  endfunction

  // One request at a time, served at the next falling edge by the site it names
  int unsigned upset_group;
  int unsigned upset_unit;
  bit          upset_go;
  bit          upset_hit;

  `define XH_FLIP_COPY(path) \
    begin \
      int unsigned copy_index; \
      int unsigned bit_index; \
      copy_index = $urandom % 3; \
      bit_index = $urandom % $bits(path.copy_q[0]); \
      path.copy_q[copy_index][bit_index] = ~path.copy_q[copy_index][bit_index]; \
    end

  for (genvar r = 0; r < ROWS; r++) begin : g_upset_row
    for (genvar c = 0; c < COLUMNS; c++) begin : g_upset_column
      always @(negedge clk) begin
        if (upset_go && upset_group < UPSET_FIRST_OUTPUT && upset_unit == r * COLUMNS + c) begin
          int unsigned picks[$];
          int unsigned pick;
          int unsigned i;
          int unsigned v;
          int unsigned k;
          xbar_word_t  word;
          upset_go  = 0;
          upset_hit = 1;
          picks.delete();
          case (upset_group)
            UPSET_BUS: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.u_bus)
            UPSET_BUFFER: begin
              case ($urandom % GROUP_SIZE)
                0: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.g_buffer[0].u_state)
                1: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.g_buffer[1].u_state)
                2: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.g_buffer[2].u_state)
                3: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.g_buffer[3].u_state)
                4: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.g_buffer[4].u_state)
                5: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.g_buffer[5].u_state)
                6: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.g_buffer[6].u_state)
                default: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.g_buffer[7].u_state)
              endcase
            end
            UPSET_SLOT_FREE: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.u_slot_free)
            UPSET_TRANSFER: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.u_transfer)
            UPSET_HOLD: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.u_hold)
            UPSET_REPORT: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.u_report)
            UPSET_OUT: `XH_FLIP_COPY(dut.g_row[r].g_column[c].u_subswitch.u_out)
            UPSET_ORDER: begin
              case ($urandom % 3)
                0: begin
                  pick = $urandom % $bits(dut.g_row[r].g_column[c].u_subswitch.older_q);
                  dut.g_row[r].g_column[c].u_subswitch.older_q[pick] ^= 1'b1;
                end
                1: begin
                  pick = $urandom % $bits(dut.g_row[r].g_column[c].u_subswitch.tie_q);
                  dut.g_row[r].g_column[c].u_subswitch.tie_q[pick] ^= 1'b1;
                end
                default: begin
                  pick = $urandom % $bits(dut.g_row[r].g_column[c].u_subswitch.front_held_q);
                  dut.g_row[r].g_column[c].u_subswitch.front_held_q[pick] ^= 1'b1;
                end
              endcase
            end
            UPSET_AGE: begin
              if ($urandom % 4 == 0) begin
                pick = $urandom % $bits(dut.age_count_q);
                dut.age_count_q[pick] ^= 1'b1;
              end else begin
                i = $urandom % GROUP_SIZE;
                k = $urandom % LANES;
                v = $urandom % 3;
                pick = $urandom % $bits(dut.g_row[r].g_column[c].u_subswitch.out_age_q[0][0][0]);
                dut.g_row[r].g_column[c].u_subswitch.out_age_q[i][k][v][pick] ^= 1'b1;
              end
            end
            UPSET_BUS_WORD: begin
              for (int n = 0; n < GROUP_SIZE; n++)
              if (dut.g_row[r].g_column[c].u_subswitch.bus_q[n].valid &&
                  !upset_taken(dut.g_row[r].g_column[c].u_subswitch.bus_word_q[n]))
                picks.push_back(n);
              if (picks.size() == 0) upset_hit = 0;
              else begin
                i = picks[$urandom%picks.size()];
                word = dut.g_row[r].g_column[c].u_subswitch.bus_word_q[i];
                dut.g_row[r].g_column[c].u_subswitch.bus_word_q[i] = upset_flip_word(word);
              end
            end
            UPSET_SLOT_WORD: begin
              for (int n = 0; n < GROUP_SIZE * NUM_VCS; n++) begin
                i = n / NUM_VCS;
                v = n % NUM_VCS;
                if (dut.g_row[r].g_column[c].u_subswitch.buffer_q[i].count[v] != 0 &&
                    !upset_taken(dut.g_row[r].g_column[c].u_subswitch.slot_word_q[i][v][
                    dut.g_row[r].g_column[c].u_subswitch.buffer_q[i].read[v]]))
                  picks.push_back(n);
              end
              if (picks.size() == 0) upset_hit = 0;
              else begin
                pick = picks[$urandom%picks.size()];
                i = pick / NUM_VCS;
                v = pick % NUM_VCS;
                k = dut.g_row[r].g_column[c].u_subswitch.buffer_q[i].read[v];
                word = dut.g_row[r].g_column[c].u_subswitch.slot_word_q[i][v][k];
                dut.g_row[r].g_column[c].u_subswitch.slot_word_q[i][v][k] = upset_flip_word(word);
              end
            end
            UPSET_OUT_WORD: begin
              for (int n = 0; n < GROUP_SIZE * LANES; n++) begin
                i = n / LANES;
                k = n % LANES;
                if (dut.g_row[r].g_column[c].u_subswitch.out_q[i][k].count != 0 &&
                    !upset_taken(dut.g_row[r].g_column[c].u_subswitch.out_word_q[i][k][
                    dut.g_row[r].g_column[c].u_subswitch.out_q[i][k].read]))
                  picks.push_back(n);
              end
              if (picks.size() == 0) upset_hit = 0;
              else begin
                pick = picks[$urandom%picks.size()];
                i = pick / LANES;
                k = pick % LANES;
                v = dut.g_row[r].g_column[c].u_subswitch.out_q[i][k].read;
                word = dut.g_row[r].g_column[c].u_subswitch.out_word_q[i][k][v];
                dut.g_row[r].g_column[c].u_subswitch.out_word_q[i][k][v] = upset_flip_word(word);
              end
            end
            default: upset_hit = 0;
          endcase
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_upset_output
    always @(negedge clk) begin
      if (upset_go && upset_group >= UPSET_FIRST_OUTPUT && upset_unit == o) begin
        xbar_word_t word;
        upset_go  = 0;
        upset_hit = 1;
        case (upset_group)
          UPSET_COLUMN_VALID: `XH_FLIP_COPY(dut.g_output[o].u_column.u_valid)
          UPSET_COLUMN_PAID: `XH_FLIP_COPY(dut.g_output[o].u_column.u_paid)
          UPSET_ASSIGN_STATE: `XH_FLIP_COPY(dut.g_output[o].u_assign.u_state)
          UPSET_ASSIGN_WIRE: `XH_FLIP_COPY(dut.g_output[o].u_assign.u_wire)
          UPSET_POINTER: begin
            int unsigned pick;
            if ($urandom % 2 == 0) begin
              pick = $urandom % $bits(dut.g_output[o].u_column.pointer_q);
              dut.g_output[o].u_column.pointer_q[pick] ^= 1'b1;
            end else begin
              pick = $urandom % $bits(dut.g_output[o].u_assign.u_draw.pointer_q);
              dut.g_output[o].u_assign.u_draw.pointer_q[pick] ^= 1'b1;
            end
          end
          UPSET_COLUMN_WORD: begin
            if (!dut.g_output[o].u_column.out_valid ||
                upset_taken(dut.g_output[o].u_column.out_word))
              upset_hit = 0;
            else begin
              word = dut.g_output[o].u_column.out_word;
              dut.g_output[o].u_column.out_word = upset_flip_word(word);
            end
          end
          default: upset_hit = 0;
        endcase
      end
    end
  end

  `undef XH_FLIP_COPY

  // One flip at the next falling edge. A flip in a voted copy must show as
  // exactly one repair pulse at the next rising edge, any other flip as none.
  task automatic force_upset(input int unsigned group, input int unsigned unit, output bit hit,
                             output bit counted_right);
    int unsigned pulses_before;
    @(posedge clk);
    upset_group = group;
    upset_unit  = unit;
    upset_hit   = 0;
    upset_go    = 1;
    @(negedge clk);
    pulses_before = repair_pulses;
    @(negedge clk);
    upset_go = 0;
    hit = upset_hit;
    counted_right = repair_pulses == pulses_before + (upset_voted(group) ? 1 : 0);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Random traffic from every input with backpressure at both ends
  task automatic test_random(input int unsigned packets_per_port, input int unsigned hot_ports);
    for (int o = 0; o < NUM_PORTS; o++) lane_stall_percent[o] = 10 + $urandom % 40;
    launch_gap_percent = 10;
    return_percent = 60;
    for (int n = 0; n < packets_per_port; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int unsigned vc;
        int unsigned target;
        int unsigned roll;
        roll = $urandom % 100;
        vc = roll < 20 ? VC_CONTROL : roll < 40 ? VC_ESCAPE : roll < 70 ? VC_ADAPTIVE_A : VC_ADAPTIVE_B;
        target = (hot_ports != 0) ? ($urandom % hot_ports) * (NUM_PORTS / hot_ports) + 3 :
            $urandom % NUM_PORTS;
        void'(make_packet(p, vc, target, vc >= VC_ADAPTIVE_A && ($urandom % 100) < 15,
                          random_length(), 0));
      end
      wait_cycles(20 + $urandom % 20);
      if (n % 8 == 7) begin
        int unsigned o;
        int unsigned v;
        o = $urandom % NUM_PORTS;
        v = $urandom % NUM_VCS;
        credit_block[o][v] = 1;
        wait_cycles(50 + $urandom % 100);
        credit_block[o][v] = 0;
      end
    end
    drain("random", 100000);
    check_rest("random");
    $display("FIGURE xbar_hier_vc0_worst_cycles %0d", vc0_worst);
  endtask

  // One VC of one input streams to one output per subswitch, four at a time.
  // The rate within packets shows the subswitch credit loop, and the rate
  // over the window adds the handoff of the output VC between packets.
  task automatic test_stream();
    localparam int unsigned WINDOW = 600;
    real         lowest;
    real         overall;
    int unsigned start    [ROWS];
    int unsigned first_id;
    int unsigned body_flits;
    longint      body_cycles;
    lowest = 2.0;
    overall = 2.0;
    for (int phase = 0; phase < COLUMNS; phase++) begin
      first_id = next_id;
      for (int r = 0; r < ROWS; r++) begin
        int unsigned source;
        int unsigned target;
        source = r * GROUP_SIZE + 2;
        target = ((r + phase) % COLUMNS) * GROUP_SIZE + 6;
        for (int n = 0; n < 40; n++) void'(make_packet(source, VC_ADAPTIVE_A, target, 0, 32, 0));
      end
      wait_cycles(100);
      for (int r = 0; r < ROWS; r++) start[r] = out_flits[((r + phase) % COLUMNS) * GROUP_SIZE + 6];
      wait_cycles(WINDOW);
      for (int r = 0; r < ROWS; r++) begin
        int unsigned target;
        real         rate;
        target = ((r + phase) % COLUMNS) * GROUP_SIZE + 6;
        rate = real'(out_flits[target] - start[r]) / WINDOW;
        if (rate < overall) overall = rate;
        $display("SUMMARY stream: input %0d to output %0d, %0.3f flits per cycle over the window",
                 r * GROUP_SIZE + 2, target, rate);
      end
      drain($sformatf("stream phase %0d", phase), 20000);

      body_flits  = 0;
      body_cycles = 0;
      foreach (all_packets[i]) begin
        if (all_packets[i].id < first_id || all_packets[i].delivered != all_packets[i].length())
          continue;
        body_flits += all_packets[i].length() - 1;
        body_cycles += longint'(all_packets[i].done_cycle - all_packets[i].first_out_cycle);
      end
      if (body_cycles != 0 && real'(body_flits) / body_cycles < lowest)
        lowest = real'(body_flits) / body_cycles;
    end
    $display("FIGURE xbar_hier_stream_rate_in_packet_min %0.3f", lowest);
    $display("FIGURE xbar_hier_stream_rate_with_handoff_min %0.3f", overall);
    if (lowest < 0.99)
      fail($sformatf("stream: one VC reached only %0.3f flits per cycle within packets", lowest));
    check_rest("stream");
  endtask

  // Bulk stopped both at the subswitch (no credit) and at the column (no room);
  // VC0 from every row must still pass each stage
  task automatic test_vc0_first();
    localparam int unsigned TARGET_A = 13;
    localparam int unsigned TARGET_B = 21;
    for (int v = VC_ESCAPE; v < NUM_VCS; v++) credit_block[TARGET_A][v] = 1;
    lane_block[TARGET_B][LANE_BULK] = 1;
    return_percent = 100;
    for (int n = 0; n < 6; n++)
      for (int r = 0; r < ROWS; r++)
        for (int k = 0; k < 2; k++) begin
          void'(make_packet(r * GROUP_SIZE + k, VC_ADAPTIVE_A + k, TARGET_A, 0, 32, 0));
          void'(make_packet(r * GROUP_SIZE + 4 + k, VC_ESCAPE + k, TARGET_B, 0, 32, 0));
        end
    wait_cycles(400);
    vc0_worst = 0;
    for (int n = 0; n < 12; n++) begin
      for (int r = 0; r < ROWS; r++) begin
        void'(make_packet(r * GROUP_SIZE + 7, VC_CONTROL, (n % 2 == 1) ? TARGET_A : TARGET_B, 0, 8, 0));
        wait_cycles(30);
      end
    end
    wait_cycles(100);
    $display("FIGURE xbar_hier_vc0_past_blocked_bulk_worst_cycles %0d", vc0_worst);
    foreach (all_packets[i])
    if (all_packets[i].in_vc == VC_CONTROL && all_packets[i].delivered != all_packets[i].length())
      fail($sformatf("vc0 first: %s held behind stopped bulk", all_packets[i].describe()));
    if (vc0_worst > VC0_LATENCY_LIMIT)
      fail($sformatf("vc0 first: a VC0 flit took %0d cycles, limit %0d", vc0_worst, VC0_LATENCY_LIMIT));
    drain("vc0 first", 50000);
    check_rest("vc0 first");
  endtask

  // Downstream buffers of two flits reserved and four shared, fed from every
  // row at once, so holders at four subswitches contend for each pool credit
  task automatic test_pool();
    reserved = 2;
    pool = 4;
    return_percent = 20;
    for (int o = 0; o < NUM_PORTS; o++) lane_stall_percent[o] = 20;
    for (int n = 0; n < 30; n++) begin
      for (int r = 0; r < ROWS; r++)
        for (int v = 0; v < NUM_VCS; v++)
          void'(make_packet(r * GROUP_SIZE + v, v, (n % 2 == 1) ? 11 : 26, 0, random_length(), 0));
      wait_cycles(60);
    end
    drain("pool", 100000);
    check_rest("pool");
  endtask

  // Adaptive packet A stopped downstream with its tail in the subswitch
  // buffer; escape packet B behind it on the same input VC takes buffer 1
  // and must still leave
  task automatic test_escape();
    localparam int unsigned SOURCE = 3;
    localparam int unsigned BLOCKED = 13;
    localparam int unsigned ESCAPE_PORT = 14;
    xh_packet blocker;
    xh_packet first;
    xh_packet escaping;
    return_percent = 100;
    for (int v = VC_ADAPTIVE_A; v < NUM_VCS; v++) credit_block[BLOCKED][v] = 1;
    blocker = make_packet(9, VC_ADAPTIVE_B, BLOCKED, 0, 8, 0);
    wait_cycles(30);
    first = make_packet(SOURCE, VC_ADAPTIVE_A, BLOCKED, 0, 3, 0);
    wait_cycles(30);
    escaping = make_packet(SOURCE, VC_ADAPTIVE_A, ESCAPE_PORT, 1, 8, 0);
    wait_cycles(200);
    if (first.launched != first.length() || first.delivered != 0)
      fail($sformatf("escape: %s not stopped in the subswitch as set up", first.describe()));
    if (escaping.delivered != escaping.length())
      fail($sformatf(
           "escape: %s delivered %0d of %0d flits while %s is stopped",
           escaping.describe(),
           escaping.delivered,
           escaping.length(),
           first.describe()
           ));
    drain("escape", 20000);
    check_rest("escape");
  endtask

  // The next owner of a VC is dropped before its head is launched, as the
  // allocator does on an abort, and a packet that owned it passes the VC on
  task automatic abort_packet(input xh_packet packet);
    int unsigned o;
    int unsigned v;
    int unsigned column;
    o = packet.out_port;
    v = packet.out_vc;
    column = o / GROUP_SIZE;
    if (packet.launched != 0) fail($sformatf("abort: %s already launched", packet.describe()));
    if (next_owner[o][v] == packet) next_owner[o][v] = null;
    if (owner[o][v] == packet) begin
      owner[o][v] = next_owner[o][v];
      next_owner[o][v] = null;
    end
    foreach (out_order[o][v][i])
    if (out_order[o][v][i] == packet) begin
      out_order[o][v].delete(i);
      break;
    end
    foreach (pending[packet.in_port][packet.in_vc][i])
    if (pending[packet.in_port][packet.in_vc][i] == packet) begin
      pending[packet.in_port][packet.in_vc].delete(i);
      break;
    end
    if (claim[packet.in_port][column][buffer_of(packet, v)] == packet)
      claim[packet.in_port][column][buffer_of(packet, v)] = null;
    packet.aborted = 1;
  endtask

  // The packet timer cuts a packet whose head has left its input. The rest
  // is dropped at the input and an error end mark takes its place.
  task automatic cut_rest(input xh_packet packet);
    xbar_word_t word;
    if (packet.launched == 0 || packet.launched == packet.length())
      fail($sformatf("cut: %s has %0d flits launched", packet.describe(), packet.launched));
    word = packet.words[packet.launched];
    word.flit.flit.kind = KIND_ERROR;
    while (packet.words.size() > packet.launched) void'(packet.words.pop_back());
    packet.words.push_back(word);
    packet.cut = 1;
    packet.hold_launch = 0;
  endtask

  // VC0 packets from two inputs of every row to one output, so each handoff
  // finds the next owner's head waiting at its subswitch. The gaps between
  // one packet's tail and the next one's head show the handoff.
  task automatic test_handoff();
    localparam int unsigned TARGET = 13;
    int unsigned first_id;
    int unsigned handoffs;
    int unsigned worst_gap;
    int unsigned gaps;
    xh_packet    ordered   [$];
    for (int n = 0; n < 12; n++)
      for (int r = 0; r < ROWS; r++)
        for (int k = 0; k < 2; k++)
          void'(make_packet(r * GROUP_SIZE + 1 + 3 * k, (n % 2 == 0) ? VC_CONTROL : VC_ESCAPE,
                            TARGET + (n % 2), 0, 8, 0));
    first_id = 1;
    drain("handoff", 20000);
    handoffs = 0;
    worst_gap = 0;
    gaps = 0;
    for (int port = TARGET; port <= TARGET + 1; port++) begin
      ordered.delete();
      foreach (all_packets[i]) if (all_packets[i].out_port == port) ordered.push_back(all_packets[i]);
      ordered.sort(x) with (x.first_out_cycle);
      for (int i = 1; i < ordered.size(); i++) begin
        longint unsigned gap;
        // Only handoffs whose next head sat at its subswitch count
        if (ordered[i].launch_cycle[0] + 4 >= ordered[i-1].done_cycle) continue;
        gap = ordered[i].first_out_cycle - ordered[i-1].done_cycle - 1;
        handoffs++;
        gaps += int'(gap);
        if (gap > worst_gap) worst_gap = int'(gap);
      end
    end
    $display("FIGURE xbar_hier_handoff_count %0d", handoffs);
    $display("FIGURE xbar_hier_handoff_idle_worst_cycles %0d", worst_gap);
    $display("FIGURE xbar_hier_handoff_idle_total_cycles %0d", gaps);
    if (handoffs < 40) fail($sformatf("handoff: only %0d handoffs with a waiting head", handoffs));
    if (worst_gap > HANDOFF_IDLE_LIMIT)
      fail($sformatf("handoff: %0d idle cycles at a handoff, limit %0d", worst_gap, HANDOFF_IDLE_LIMIT));
    check_rest("handoff");
  endtask

  // Owner and next owner in one row, with the owner slowed downstream so its
  // holder keeps credits while the next owner waits beside it
  task automatic test_next_row();
    localparam int unsigned TARGET = 13;
    return_percent = 30;
    lane_stall_percent[TARGET] = 50;
    for (int n = 0; n < 10; n++) begin
      for (int r = 0; r < ROWS; r++) begin
        void'(make_packet(r * GROUP_SIZE + 1, VC_ESCAPE, TARGET, 0, 24, 0));
        void'(make_packet(r * GROUP_SIZE + 2, VC_ESCAPE, TARGET, 0, 1 + n % 3, 0));
        void'(make_packet(r * GROUP_SIZE + 4, VC_CONTROL, TARGET, 0, 16, 0));
        void'(make_packet(r * GROUP_SIZE + 5, VC_CONTROL, TARGET, 0, 1 + n % 2, 0));
      end
      wait_cycles(80);
    end
    drain("next row", 50000);
    check_rest("next row");
  endtask

  // A next owner is served with credits after the owner's tail passed its
  // subswitch, then dropped before it launches. Its credits must come back
  // and serve the packet that takes the VC after it.
  task automatic test_next_abort();
    localparam int unsigned TARGET = 21;
    xh_packet first;
    xh_packet dropped;
    xh_packet later;
    return_percent = 100;
    lane_block[TARGET][LANE_VC0] = 1;
    first = make_packet(9, VC_CONTROL, TARGET, 0, 3, 0);
    wait_cycles(5);
    dropped = make_packet(17, VC_CONTROL, TARGET, 0, 8, 0);
    dropped.hold_launch = 1;
    wait_cycles(60);
    if (next_owner[TARGET][VC_CONTROL] != dropped || first.launched != first.length())
      fail("next abort: next owner not set up");
    abort_packet(dropped);
    wait_cycles(20);
    lane_block[TARGET][LANE_VC0] = 0;
    later = make_packet(25, VC_CONTROL, TARGET, 0, 8, 0);
    wait_cycles(200);
    if (first.delivered != first.length() || later.delivered != later.length())
      fail($sformatf("next abort: %0d of %0d and %0d of %0d flits delivered", first.delivered,
                     first.length(), later.delivered, later.length()));
    $display("FIGURE xbar_hier_next_abort_credits_idle %0d",
             spends[TARGET][VC_CONTROL] - paid_flits[TARGET][VC_CONTROL] - given[TARGET][VC_CONTROL]);
    drain("next abort", 20000);
    check_rest("next abort");
  endtask

  // Owner, next owner from another row and next owner from the owner's row
  // on a port that dies with all three waiting. The owner's last flit is
  // held at its input, and the owner is cut after the others have drained,
  // so the next owner in its row finds the subswitch free. Only the owner
  // passes without a credit and only its end mark releases the VC.
  task automatic test_next_dead();
    localparam int unsigned TARGET = 29;
    xh_packet owners[2];
    return_percent = 100;
    for (int n = 0; n < 6; n++) begin
      lane_block[TARGET][LANE_VC0] = 1;
      lane_block[TARGET][LANE_BULK] = 1;
      owners[0] = make_packet(3, VC_CONTROL, TARGET, 0, 10, 0);
      void'(make_packet(4, VC_CONTROL, TARGET, 0, 1, 0));
      void'(make_packet(11, VC_CONTROL, TARGET, 0, 1, 0));
      owners[1] = make_packet(12, VC_ESCAPE, TARGET, 0, 10, 0);
      void'(make_packet(13, VC_ESCAPE, TARGET, 0, 1, 0));
      void'(make_packet(20, VC_ESCAPE, TARGET, 0, 1, 0));
      wait_cycles(40);
      foreach (owners[k]) begin
        if (owners[k].launched >= owners[k].length())
          fail($sformatf("next dead: %s launched whole while blocked", owners[k].describe()));
        owners[k].hold_launch = 1;
      end
      dead[TARGET] <= 1'b1;
      wait_cycles(2);
      lane_block[TARGET][LANE_VC0] = 0;
      lane_block[TARGET][LANE_BULK] = 0;
      wait_cycles(40);
      foreach (owners[k]) cut_rest(owners[k]);
      wait_cycles(100);

      // A head not yet granted waits for the port to return
      foreach (all_packets[i])
        if (all_packets[i].granted && all_packets[i].delivered != all_packets[i].length())
          fail($sformatf("next dead: %s left with %0d flits out, round %0d",
                         all_packets[i].describe(), all_packets[i].delivered, n));
      dead[TARGET] <= 1'b0;
      wait_cycles(60);
      if (undelivered() != 0) fail($sformatf("next dead: %0d packets left, round %0d", undelivered(), n));
    end
    drain("next dead", 20000);
    check_rest("next dead");
  endtask

  // Packets committed to a port on each class, stopped downstream with flits
  // in the subswitch and the rest at the input. On a death the subswitch
  // passes what it holds without a credit and the input launches nothing
  // more, so the rest waits for the packet timer or for the port to return.
  // A port that stops without a death keeps every flit and credit.
  task automatic dead_setup(input int unsigned target, input int unsigned round,
                            output xh_packet packets[3]);
    lane_block[target][LANE_VC0] = 1;
    lane_block[target][LANE_BULK] = 1;
    packets[0] = make_packet(2 + round % 4, VC_CONTROL, target, 0, 24, 0);
    packets[1] = make_packet(9 + round % 4, VC_ESCAPE, target, 0, 24, 0);
    packets[2] = make_packet(17 + round % 4, VC_ADAPTIVE_A, target, 0, 24, 0);
    wait_cycles(60);
    foreach (packets[k])
      if (!packets[k].granted || packets[k].launched == 0 ||
          packets[k].launched == packets[k].length())
        fail($sformatf("dead hold: %s not part launched as set up (%0d flits)",
                       packets[k].describe(), packets[k].launched));
  endtask

  task automatic test_dead_hold();
    localparam int unsigned TARGET = 22;
    xh_packet    packets[3];
    int unsigned launched[3];
    int unsigned spends_before;

    return_percent = 100;
    for (int round = 0; round < 6; round++) begin
      dead_setup(TARGET, round, packets);

      // Death: the subswitch drains unpaid, the input holds the rest
      foreach (packets[k]) launched[k] = packets[k].launched;
      spends_before = 0;
      for (int v = 0; v < NUM_VCS; v++) spends_before += spends[TARGET][v];
      dead[TARGET] <= 1'b1;
      wait_cycles(2);
      lane_block[TARGET][LANE_VC0] = 0;
      lane_block[TARGET][LANE_BULK] = 0;
      wait_cycles(80);
      foreach (packets[k]) begin
        if (packets[k].launched != launched[k])
          fail($sformatf("dead hold: %s launched %0d flits toward the dead port", packets[k].describe(),
                         packets[k].launched - launched[k]));
        if (packets[k].delivered != packets[k].launched)
          fail($sformatf("dead hold: %s kept %0d flits in the crossbar while its port was dead",
                         packets[k].describe(), packets[k].launched - packets[k].delivered));
        if (packets[k].released) fail($sformatf("dead hold: %s released early", packets[k].describe()));
      end
      for (int v = 0; v < NUM_VCS; v++) spends_before -= spends[TARGET][v];
      if (spends_before != 0) fail($sformatf("dead hold: %0d credits drawn while dead", -spends_before));

      if (round % 2 == 0) begin
        // Packet timers expire: the end marks pass unpaid and release every VC
        foreach (packets[k]) cut_rest(packets[k]);
        wait_cycles(40);
        foreach (packets[k])
          if (!packets[k].released || packets[k].delivered != packets[k].length())
            fail($sformatf("dead hold: %s not closed by its end mark (%0d of %0d out)",
                           packets[k].describe(), packets[k].delivered, packets[k].length()));
        dead[TARGET] <= 1'b0;
        wait_cycles(20);
      end else begin
        // The port returns first: the rest goes on credits
        dead[TARGET] <= 1'b0;
        wait_cycles(300);
        foreach (packets[k])
          if (packets[k].delivered != packets[k].length())
            fail($sformatf("dead hold: %s has %0d of %0d flits out after the port returned",
                           packets[k].describe(), packets[k].delivered, packets[k].length()));
      end
    end
    $display("FIGURE xbar_hier_dead_hold_rounds 6");

    // Stopped without a death: nothing passes until the port takes again
    dead_setup(TARGET, 0, packets);
    for (int v = 0; v < NUM_VCS; v++) credit_block[TARGET][v] = 1;
    lane_block[TARGET][LANE_VC0] = 0;
    lane_block[TARGET][LANE_BULK] = 0;
    wait_cycles(200);
    foreach (packets[k])
      if (packets[k].delivered == packets[k].length())
        fail($sformatf("dead hold: %s finished on a stopped port", packets[k].describe()));
    for (int v = 0; v < NUM_VCS; v++) credit_block[TARGET][v] = 0;
    drain("dead hold", 20000);
    check_rest("dead hold");
  endtask

  // Every input keeps four bulk packets queued on each of VC1 to VC3, to
  // uniformly random other outputs, with credits returned at once. The load
  // is counted over a window after the warm-up.
  task automatic test_uniform();
    localparam int unsigned WARMUP = 1500;
    localparam int unsigned WINDOW = 3000;
    localparam int unsigned QUEUED = 4;
    int unsigned start[NUM_PORTS];
    real         total;
    real         lowest;
    int unsigned lowest_port;
    return_percent = 100;
    for (int t = 0; t < WARMUP + WINDOW; t++) begin
      for (int p = 0; p < NUM_PORTS; p++)
        for (int v = VC_ESCAPE; v < NUM_VCS; v++)
          while (pending[p][v].size() < QUEUED) begin
            int unsigned target;
            do target = $urandom % NUM_PORTS; while (target == p);
            void'(make_packet(p, v, target, 0, 8 + $urandom % 25, 0));
          end
      if (t == WARMUP) begin
        for (int o = 0; o < NUM_PORTS; o++) start[o] = out_flits[o];
        idle_unallocated  = 0;
        idle_buffers_full = 0;
      end
      @(posedge clk);
    end

    total = 0.0;
    lowest = 2.0;
    lowest_port = 0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      real rate;
      rate = real'(out_flits[o] - start[o]) / WINDOW;
      total += rate;
      if (rate < lowest) begin
        lowest = rate;
        lowest_port = o;
      end
    end
    $display("FIGURE xbar_uniform_load_mean %0.3f", total / NUM_PORTS);
    $display("FIGURE xbar_uniform_load_min %0.3f (port %0d)", lowest, lowest_port);
    $display("FIGURE xbar_uniform_input_idle_unallocated %0.3f",
             real'(idle_unallocated) / (WINDOW * NUM_PORTS));
    $display("FIGURE xbar_uniform_input_idle_buffers_full %0.3f",
             real'(idle_buffers_full) / (WINDOW * NUM_PORTS));
    drain("uniform", 100000);
    check_rest("uniform");
  endtask

  // Random traffic with one forced upset every few cycles, in every group of
  // the state-group table in turn. No flit may be lost, repeated or changed,
  // apart from the one bit of a flipped word, which the output check corrects.
  bit upset_traffic;

  task automatic upset_traffic_loop();
    while (upset_traffic) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int unsigned vc;
        int unsigned roll;
        roll = $urandom % 100;
        vc = roll < 20 ? VC_CONTROL : roll < 40 ? VC_ESCAPE : roll < 70 ? VC_ADAPTIVE_A : VC_ADAPTIVE_B;
        void'(make_packet(p, vc, $urandom % NUM_PORTS, vc >= VC_ADAPTIVE_A && ($urandom % 100) < 15,
                          random_length(), 0));
      end
      wait_cycles(25 + $urandom % 20);
    end
  endtask

  task automatic test_upset();
    localparam int unsigned ROUNDS = 24;
    localparam int unsigned TRIES = 40;
    int unsigned flips  [UPSET_GROUPS];
    int unsigned wrong  [UPSET_GROUPS];
    int unsigned voted;
    int unsigned words;

    for (int o = 0; o < NUM_PORTS; o++) lane_stall_percent[o] = 10 + $urandom % 40;
    launch_gap_percent = 10;
    return_percent = 60;
    for (int g = 0; g < UPSET_GROUPS; g++) begin
      flips[g] = 0;
      wrong[g] = 0;
    end

    upset_traffic = 1;
    fork
      upset_traffic_loop();
    join_none
    wait_cycles(300);

    for (int n = 0; n < ROUNDS; n++) begin
      for (int g = 0; g < UPSET_GROUPS; g++) begin
        for (int t = 0; t < TRIES; t++) begin
          bit hit;
          bit counted_right;
          force_upset(g, $urandom % (g < UPSET_FIRST_OUTPUT ? ROWS * COLUMNS : NUM_PORTS), hit,
                      counted_right);
          if (!counted_right) wrong[g]++;
          if (hit) begin
            flips[g]++;
            break;
          end
        end
        wait_cycles(2 + $urandom % 6);
      end
      $display("NOTE  upset round %0d ends at cycle %0d with %0d packets in flight", n, cycle,
               undelivered());
    end
    upset_traffic = 0;
    drain("upset", 100000);
    check_rest("upset");

    voted = 0;
    words = 0;
    for (int g = 0; g < UPSET_GROUPS; g++) begin
      $display("SUMMARY upset: %-40s %3d flips, %0d with a wrong repair count", UPSET_NAMES[g],
               flips[g], wrong[g]);
      if (flips[g] == 0) fail($sformatf("upset: no flip landed in the %s", UPSET_NAMES[g]));
      if (wrong[g] != 0)
        fail($sformatf("upset: %0d flips in the %s with a wrong repair count", wrong[g],
                       UPSET_NAMES[g]));
      if (upset_voted(g)) voted += flips[g];
      if (upset_word(g)) words += flips[g];
    end
    $display("FIGURE xbar_hier_upset_voted_flips %0d", voted);
    $display("FIGURE xbar_hier_upset_repair_pulses %0d", repair_pulses);
    $display("FIGURE xbar_hier_upset_word_flips %0d", words);
    if (repair_pulses != voted)
      fail($sformatf("upset: %0d repair pulses for %0d flips in voted copies", repair_pulses, voted));
    if (words_restored != words || upset_bad.size() != 0)
      fail($sformatf("upset: %0d of %0d flipped words came out with their one flip", words_restored,
                     words));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned watchdog;
    if (!$value$plusargs("test=%s", test_name)) test_name = "xbar_hier_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    if (!$value$plusargs("round_robin=%d", round_robin)) round_robin = 0;
    if (!$value$plusargs("bulk_limit=%d", bulk_limit)) bulk_limit = NUM_VCS;
    if (!$value$plusargs("lookahead=%d", lookahead)) lookahead = 1;
    if (!$value$plusargs("grant_delay=%d", grant_delay)) grant_delay = 0;
    if (!$value$plusargs("route_delay=%d", route_delay)) route_delay = 0;
    void'($urandom(seed));

    cycle = 0;
    error_count = 0;
    next_id = 1;
    running = 0;
    vc0_worst = 0;
    repair_pulses = 0;
    words_restored = 0;
    upset_go = 0;
    upset_traffic = 0;
    reserved = VC_RESERVED;
    pool = SHARED_POOL;
    launch_gap_percent = 0;
    return_percent = 100;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lane_stall_percent[p] = 0;
      rotation[p] = VC_ESCAPE;
      out_flits[p] = 0;
      dead_seen[p] = 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        owner[p][v] = null;
        next_owner[p][v] = null;
        spent[p][v] = 0;
        spends[p][v] = 0;
        given[p][v] = 0;
        paid_flits[p][v] = 0;
        held[p][v] = 0;
        credit_block[p][v] = 0;
        for (int c = 0; c < COLUMNS; c++) begin
          credits[p][c][v] = BUFFER_SLOTS;
          claim[p][c][v] = null;
        end
      end
      for (int l = 0; l < LANES; l++) lane_block[p][l] = 0;
    end
    launch_valid = '0;
    launch_word = '0;
    launch_in_vc = '0;
    launch_port = '0;
    launch_out_vc = '0;
    launch_start = '0;
    launch_end = '0;
    launch_error = '0;
    available = '0;
    dead = '0;
    room = '0;
    vc_busy = '0;
    vc_owner = '0;
    vc_next_valid = '0;
    vc_next = '0;
    next_enabled = 1;

    rst_n = 1'b0;
    wait_cycles(8);
    rst_n <= 1'b1;
    wait_cycles(2);
    running = 1;

    fork
      begin
        wait_cycles(watchdog);
        fail($sformatf("watchdog: %0d cycles", watchdog));
        finish_test();
      end
    join_none

    case (test_name)
      "xbar_hier_random":    test_random(40, 0);
      "xbar_hier_hotspot":   test_random(30, 4);
      "xbar_hier_stream":    test_stream();
      "xbar_hier_vc0_first": test_vc0_first();
      "xbar_hier_pool":      test_pool();
      "xbar_hier_escape":    test_escape();
      "xbar_hier_handoff":   test_handoff();
      "xbar_hier_next_row":  test_next_row();
      "xbar_hier_next_abort": test_next_abort();
      "xbar_hier_next_dead": test_next_dead();
      "xbar_hier_dead_hold": test_dead_hold();
      "xbar_uniform":        test_uniform();
      "xbar_hier_upset":     test_upset();
      default:               fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
