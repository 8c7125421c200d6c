// =============================================================================
// hmk_top_tb_pkg.sv
// Packets, reference model and scoreboard of the top bench
// =============================================================================

package hmk_top_tb_pkg;
  import hmk_pkg::*;

  // ---------------------------------------------------------------------------
  // Bench state shared by the modules
  // ---------------------------------------------------------------------------

  localparam int unsigned MAX_ERRORS_SHOWN = 1000;

  // Endpoint and serializer slots, enough for a fabric of four routers
  localparam int unsigned BENCH_SLOTS = 4 * NUM_PORTS;
  localparam int unsigned NO_CYCLE = 32'hFFFF_FFFF;

  // Packet ids have bit 31 set, so a head whose low word has bit 31 clear is a
  // management response (opcode 1 or 2 in bits 31:28)
  localparam logic [31:0] ID_FLAG = 32'h8000_0000;

  longint unsigned cycle;
  int unsigned error_count;
  string first_error;

  function automatic void fail(input string message);
    if (error_count == 0) first_error = message;
    if (error_count < MAX_ERRORS_SHOWN) $display("ERROR %0d: %s", cycle, message);
    error_count++;
  endfunction

  function automatic void note(input string message);
    $display("NOTE  %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // CRC of a link word
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] crc8(input logic [7:0] context_value, input logic [71:0] body);
    logic [79:0] message;
    logic [ 7:0] crc;
    logic        feedback;
    message = {context_value, body};
    crc = '0;
    for (int i = 79; i >= 0; i--) begin
      feedback = crc[7] ^ message[i];
      crc = {crc[6:0], 1'b0} ^ (feedback ? CRC_POLY : 8'h00);
    end
    return crc;
  endfunction

  function automatic link_word_t seal(input link_word_t word, input logic [7:0] context_value);
    link_word_t sealed;
    sealed = word;
    sealed.crc = crc8(context_value, word[LINK_BODY_W-1:0]);
    return sealed;
  endfunction

  // ---------------------------------------------------------------------------
  // Header fields, upper 32 bits of a head flit
  // ---------------------------------------------------------------------------

  localparam int unsigned H_PATH = 31;
  localparam int unsigned H_EPOCH = 30;
  localparam int unsigned H_MISROUTE = 29;

  function automatic logic [31:0] logical_header(input logic epoch, input logic misroute,
                                                 input logic [11:0] dest, input logic [15:0] user);
    return {1'b0, epoch, misroute, 1'b0, dest, user};
  endfunction

  function automatic logic [31:0] path_header(input int unsigned count,
                                              input int unsigned hops[PATH_HOPS]);
    logic [31:0] header;
    header = '0;
    header[H_PATH] = 1'b1;
    header[27:25] = 3'(count);
    for (int h = 0; h < PATH_HOPS; h++) header[24-5*h-:5] = 5'(hops[h]);
    return header;
  endfunction

  function automatic logic [31:0] strip_hop(input logic [31:0] header);
    logic [31:0] stripped;
    stripped = header;
    stripped[27:25] = header[27:25] - 3'd1;
    stripped[24:5] = header[19:0];
    stripped[4:0] = '0;
    return stripped;
  endfunction

  // ---------------------------------------------------------------------------
  // Packet
  // ---------------------------------------------------------------------------

  typedef enum int {
    FATE_DELIVER,
    FATE_MGMT,
    FATE_DROP_RANGE,
    FATE_DROP_INVALID,
    FATE_DROP_NO_PORT
  } fate_e;

  class hmk_top_packet;
    int unsigned            id;
    int unsigned            source;
    int unsigned            vc;
    logic            [63:0] data          [$];
    bit                     at_risk;
    bit                     vc0_ordered;
    int unsigned            vc0_sequence;

    // Reference model result
    fate_e                  fate;
    int unsigned            legal_port    [$];
    int unsigned            legal_vc      [$];
    logic            [31:0] legal_header  [$];

    // Observed
    int unsigned            delivered;
    bit                     truncated;
    int unsigned            cut_index;
    int unsigned            out_port;
    int unsigned            out_vc;
    longint unsigned        queued_cycle;
    longint unsigned        rx_pin_cycle;
    longint unsigned        tx_head_cycle;
    longint unsigned        tx_tail_cycle;

    function new();
      delivered = 0;
      truncated = 0;
      at_risk = 0;
      rx_pin_cycle = NO_CYCLE;
      tx_head_cycle = NO_CYCLE;
      tx_tail_cycle = NO_CYCLE;
    endfunction

    function int unsigned length();
      return data.size();
    endfunction

    function kind_e kind_of(input int unsigned index);
      if (data.size() == 1) return KIND_SINGLE;
      if (index == 0) return KIND_HEAD;
      if (index == data.size() - 1) return KIND_TAIL;
      return KIND_BODY;
    endfunction

    function logic [31:0] header();
      return data[0][63:32];
    endfunction

    function string describe();
      return $sformatf(
          "packet %08h (port %0d vc %0d, %0d flits, header %08h)",
          id,
          source,
          vc,
          data.size(),
          data[0][63:32]
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  class hmk_top_model;
    route_entry_t                 half         [        2] [TABLE_ROWS];
    bit                           programmed   [        2] [TABLE_ROWS];
    logic         [NUM_PORTS-1:0] port_enable;
    logic         [NUM_PORTS-1:0] edge_port;
    int unsigned                  link_group   [NUM_PORTS];
    logic                         active_epoch;
    logic         [NUM_PORTS-1:0] link_up;

    // A port whose link goes down and up while packets wait in queues; a packet
    // may then be routed with the port live or not, so both outcomes are legal
    int                           flap_port;

    function new();
      reset_config();
      link_up   = '1;
      flap_port = -1;
    endfunction

    function void reset_config();
      port_enable = '1;
      edge_port = '0;
      active_epoch = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) link_group[p] = p;
    endfunction

    function bit live(input int unsigned port);
      if (port == MGMT_PORT) return 1'b1;
      if (port >= NUM_PORTS) return 1'b0;
      return port_enable[port] && link_up[port];
    endfunction

    // A dead VC0 or escape port is replaced by the lowest live port of its group
    function int substitute(input int unsigned port);
      if (live(port)) return port;
      if (port == MGMT_PORT || port >= NUM_PORTS) return -1;
      for (int p = 1; p < NUM_PORTS; p++)
      if (link_group[p] == link_group[port] && live(p)) return p;
      return -1;
    endfunction

    function void add(hmk_top_packet packet, input int unsigned port, input int unsigned vc,
                      input logic [31:0] header);
      packet.legal_port.push_back(port);
      packet.legal_vc.push_back(vc);
      packet.legal_header.push_back(header);
    endfunction

    function void predict(hmk_top_packet packet);
      int unsigned        port  [$];
      int unsigned        vc    [$];
      logic        [31:0] header[$];
      fate_e              fate;
      bit                 saved;

      if (flap_port < 0) begin
        predict_now(packet);
        return;
      end
      saved = link_up[flap_port];
      link_up[flap_port] = 1'b0;
      predict_now(packet);
      port = packet.legal_port;
      vc = packet.legal_vc;
      header = packet.legal_header;
      fate = packet.fate;
      link_up[flap_port] = 1'b1;
      predict_now(packet);
      link_up[flap_port] = saved;
      foreach (port[i]) add(packet, port[i], vc[i], header[i]);
      if (fate != packet.fate) begin
        packet.at_risk = 1;
        if (fate == FATE_DELIVER) packet.fate = FATE_DELIVER;
      end
    endfunction

    function void predict_now(hmk_top_packet packet);
      logic         [31:0] header;
      logic         [31:0] out_header;
      route_entry_t        entry;
      bit                  stamped;
      logic                epoch;
      int                  port;
      int unsigned         count;
      int unsigned         hop;

      header = packet.header();
      packet.legal_port.delete();
      packet.legal_vc.delete();
      packet.legal_header.delete();

      // Path addressing
      if (header[H_PATH]) begin
        count = header[27:25];
        hop   = header[24:20];
        if (count == 0) begin
          packet.fate = FATE_MGMT;
        end else if (count > PATH_HOPS || hop >= NUM_PORTS || !live(hop)) begin
          packet.fate = FATE_DROP_NO_PORT;
        end else if (hop == MGMT_PORT) begin
          packet.fate = FATE_MGMT;
        end else begin
          packet.fate = FATE_DELIVER;
          add(packet, hop, packet.vc, strip_hop(header));
        end
        return;
      end

      // Logical addressing
      stamped = edge_port[packet.source] || packet.source == MGMT_PORT;
      epoch = stamped ? active_epoch : header[H_EPOCH];
      out_header = header;
      out_header[H_EPOCH] = epoch;
      if (header[27:16] >= TABLE_ROWS) begin
        packet.fate = FATE_DROP_RANGE;
        return;
      end
      if (!programmed[epoch][header[27:16]])
        fail($sformatf("model: row %0d epoch %0d unwritten", header[27:16], epoch));
      entry = half[epoch][header[27:16]];
      if (!entry.valid) begin
        packet.fate = FATE_DROP_INVALID;
        return;
      end
      packet.fate = FATE_DELIVER;
      case (packet.vc)
        VC_CONTROL: begin
          port = substitute(entry.vc0_port);
          if (port >= 0) add(packet, port, VC_CONTROL, out_header);
        end
        VC_ESCAPE: begin
          port = substitute(entry.escape_port);
          if (port >= 0) add(packet, port, VC_ESCAPE, out_header);
        end
        default: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (entry.minimal[p] && live(p)) begin
              add(packet, p, VC_ADAPTIVE_A, out_header);
              add(packet, p, VC_ADAPTIVE_B, out_header);
            end else if (entry.nonminimal[p] && live(p) && !header[H_MISROUTE]) begin
              out_header[H_MISROUTE] = 1'b1;
              add(packet, p, VC_ADAPTIVE_A, out_header);
              add(packet, p, VC_ADAPTIVE_B, out_header);
              out_header[H_MISROUTE] = header[H_MISROUTE];
            end
          end
          port = substitute(entry.escape_port);
          if (port >= 0) add(packet, port, VC_ESCAPE, out_header);
        end
      endcase
      if (packet.legal_port.size() == 0) packet.fate = FATE_DROP_NO_PORT;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Management responses expected on a link
  // ---------------------------------------------------------------------------

  class hmk_top_response;
    int unsigned        tag;
    int unsigned        port;
    int unsigned        vc;
    logic        [63:0] head;
    logic        [63:0] tail;
    int unsigned        delivered;
    bit                 at_risk;
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  class hmk_top_scoreboard;
    hmk_top_packet   packets[int unsigned];
    hmk_top_packet   sent                    [        $];
    hmk_top_response responses[int unsigned];

    // Packet open on each receiving port and VC
    bit              open                    [NUM_PORTS] [  NUM_VCS];
    bit              open_is_response        [NUM_PORTS] [  NUM_VCS];
    hmk_top_packet   open_packet             [NUM_PORTS] [  NUM_VCS];
    hmk_top_response open_response           [NUM_PORTS] [  NUM_VCS];
    int unsigned     open_index              [NUM_PORTS] [  NUM_VCS];

    // Last VC0 sequence delivered per source and output port
    longint          last_vc0                [NUM_PORTS] [NUM_PORTS];

    int unsigned     delivered_count;
    int unsigned     truncated_count;
    int unsigned     flits_received;
    int unsigned     packets_out             [NUM_PORTS];
    longint unsigned last_flit_cycle;

    function new();
      clear();
    endfunction

    function void clear();
      packets.delete();
      sent.delete();
      responses.delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        packets_out[p] = 0;
        for (int v = 0; v < NUM_VCS; v++) open[p][v] = 0;
        for (int q = 0; q < NUM_PORTS; q++) last_vc0[p][q] = -1;
      end
      delivered_count = 0;
      truncated_count = 0;
      flits_received  = 0;
      last_flit_cycle = 0;
    endfunction

    function void add_packet(hmk_top_packet packet);
      if (packets.exists(packet.id)) fail($sformatf("bench: id %08h reused", packet.id));
      packets[packet.id] = packet;
      sent.push_back(packet);
    endfunction

    function void expect_response(hmk_top_response response);
      responses[response.tag] = response;
    endfunction

    // A link lost its state: packets open at this receiver are closed as cut
    virtual function void close_open(input int unsigned port);
      for (int v = 0; v < NUM_VCS; v++) begin
        if (!open[port][v]) continue;
        if (open_is_response[port][v]) begin
          if (!open_response[port][v].at_risk)
            fail($sformatf(
                 "port %0d vc %0d: response %0d cut by retrain", port, v, open_response[port][v].tag
                 ));
        end else begin
          open_packet[port][v].truncated = 1;
          truncated_count++;
          if (!open_packet[port][v].at_risk)
            fail($sformatf(
                 "port %0d vc %0d: %s cut by retrain", port, v, open_packet[port][v].describe()));
        end
        open[port][v] = 0;
      end
    endfunction

    virtual function void receive(input int unsigned port, input int unsigned vc,
                                  input flit_t flit);
      hmk_top_packet   packet;
      hmk_top_response response;
      int              choice;
      int unsigned     index;

      flits_received++;
      last_flit_cycle = cycle;

      case (flit.kind)
        KIND_HEAD, KIND_SINGLE: begin
          if (open[port][vc]) begin
            fail($sformatf("port %0d vc %0d: head %016h inside an open packet", port, vc, flit.data
                 ));
            open[port][vc] = 0;
          end

          // Management response
          if (!flit.data[31]) begin
            if (!responses.exists(flit.data[27:20])) begin
              fail($sformatf("port %0d vc %0d: unexpected response head %016h", port, vc, flit.data
                   ));
              return;
            end
            response = responses[flit.data[27:20]];
            if (port != response.port || vc != response.vc)
              fail($sformatf(
                   "response %0d at port %0d vc %0d, expected port %0d vc %0d",
                   response.tag,
                   port,
                   vc,
                   response.port,
                   response.vc
                   ));
            if (flit.data != response.head)
              fail($sformatf(
                   "response %0d head %016h, expected %016h", response.tag, flit.data, response.head
                   ));
            if (flit.kind != KIND_HEAD)
              fail($sformatf("response %0d is a single flit", response.tag));
            open[port][vc] = 1;
            open_is_response[port][vc] = 1;
            open_response[port][vc] = response;
            open_index[port][vc] = 1;
            return;
          end

          if (!packets.exists(flit.data[31:0])) begin
            fail($sformatf("port %0d vc %0d: head of unknown packet %016h", port, vc, flit.data));
            return;
          end
          packet = packets[flit.data[31:0]];
          if (packet.fate != FATE_DELIVER)
            fail($sformatf(
                 "%s delivered at port %0d vc %0d, expected fate %s",
                 packet.describe(),
                 port,
                 vc,
                 packet.fate.name()
                 ));
          choice = -1;
          foreach (packet.legal_port[i])
          if (packet.legal_port[i] == port && packet.legal_vc[i] == vc) choice = i;
          if (choice < 0 && packet.fate == FATE_DELIVER)
            fail($sformatf("%s at illegal output port %0d vc %0d", packet.describe(), port, vc));
          if (choice >= 0 && flit.data[63:32] != packet.legal_header[choice])
            fail($sformatf(
                 "%s header %08h at port %0d, expected %08h",
                 packet.describe(),
                 flit.data[63:32],
                 port,
                 packet.legal_header[choice]
                 ));
          if (flit.data[31:0] != packet.data[0][31:0])
            fail($sformatf("%s head payload changed", packet.describe()));
          if (flit.kind != packet.kind_of(0))
            fail($sformatf("%s head kind %s", packet.describe(), flit.kind.name()));
          packet.out_port = port;
          packet.out_vc   = vc;
          if (flit.kind == KIND_SINGLE) begin
            complete(packet, port, vc);
          end else begin
            open[port][vc] = 1;
            open_is_response[port][vc] = 0;
            open_packet[port][vc] = packet;
            open_index[port][vc] = 1;
          end
        end

        KIND_BODY, KIND_TAIL: begin
          if (!open[port][vc]) begin
            fail($sformatf(
                 "port %0d vc %0d: %s %016h with no open packet",
                 port,
                 vc,
                 flit.kind.name(),
                 flit.data
                 ));
            return;
          end
          index = open_index[port][vc];
          if (open_is_response[port][vc]) begin
            response = open_response[port][vc];
            if (flit.kind != KIND_TAIL)
              fail($sformatf("response %0d longer than two flits", response.tag));
            if (flit.data != response.tail)
              fail($sformatf(
                   "response %0d tail %016h, expected %016h", response.tag, flit.data, response.tail
                   ));
            response.delivered++;
            if (response.delivered > 1) fail($sformatf("response %0d duplicated", response.tag));
            packets_out[port]++;
            open[port][vc] = 0;
            return;
          end
          packet = open_packet[port][vc];
          if (index >= packet.length()) begin
            fail($sformatf("%s: extra flit %016h", packet.describe(), flit.data));
            open[port][vc] = 0;
            return;
          end
          if (flit.data[63:32] != packet.data[index][63:32])
            fail($sformatf(
                 "port %0d vc %0d: flit %016h interleaved into %s",
                 port,
                 vc,
                 flit.data,
                 packet.describe()
                 ));
          else if (flit.data != packet.data[index])
            fail($sformatf(
                 "%s flit %0d is %016h, expected %016h",
                 packet.describe(),
                 index,
                 flit.data,
                 packet.data[index]
                 ));
          if (flit.kind != packet.kind_of(index))
            fail($sformatf(
                 "%s flit %0d kind %s, expected %s",
                 packet.describe(),
                 index,
                 flit.kind.name(),
                 packet.kind_of(
                     index
                 ).name()
                 ));
          open_index[port][vc] = index + 1;
          if (flit.kind == KIND_TAIL || index + 1 >= packet.length()) begin
            open[port][vc] = 0;
            complete(packet, port, vc);
          end
        end

        KIND_ERROR: begin
          if (!open[port][vc]) begin
            fail($sformatf("port %0d vc %0d: error end mark with no open packet", port, vc));
            return;
          end
          open[port][vc] = 0;
          if (open_is_response[port][vc]) begin
            if (!open_response[port][vc].at_risk)
              fail($sformatf("response %0d cut", open_response[port][vc].tag));
            return;
          end
          packet = open_packet[port][vc];
          packet.truncated = 1;
          packet.cut_index = open_index[port][vc];
          truncated_count++;
          packets_out[port]++;
          if (!packet.at_risk) fail($sformatf("%s cut with an error end mark", packet.describe()));
        end

        default:
        fail($sformatf("port %0d vc %0d: flit of kind %s delivered", port, vc, flit.kind.name()));
      endcase
    endfunction

    function void complete(hmk_top_packet packet, input int unsigned port, input int unsigned vc);
      packet.delivered++;
      delivered_count++;
      packets_out[port]++;
      if (packet.delivered > 1) fail($sformatf("%s delivered twice", packet.describe()));
      if (packet.truncated) fail($sformatf("%s delivered after being cut", packet.describe()));
      if (packet.vc == VC_CONTROL && vc == VC_CONTROL && packet.vc0_ordered) begin
        if (longint'(packet.vc0_sequence) <= last_vc0[packet.source][port])
          fail($sformatf(
               "%s VC0 order: sequence %0d after %0d from port %0d to port %0d",
               packet.describe(),
               packet.vc0_sequence,
               last_vc0[packet.source][port],
               packet.source,
               port
               ));
        else last_vc0[packet.source][port] = packet.vc0_sequence;
      end
    endfunction

    // Packets still expected somewhere
    function int unsigned outstanding();
      int unsigned count;
      count = 0;
      foreach (sent[i])
      if (sent[i].fate == FATE_DELIVER && !sent[i].at_risk && sent[i].delivered == 0) count++;
      foreach (responses[tag])
      if (!responses[tag].at_risk && responses[tag].delivered == 0) count++;
      return count;
    endfunction

    function void mark_at_risk(input int port);
      foreach (sent[i]) begin
        if (sent[i].delivered != 0 || sent[i].truncated) continue;
        if (port < 0 || sent[i].source == port) sent[i].at_risk = 1;
        foreach (sent[i].legal_port[k]) if (sent[i].legal_port[k] == port) sent[i].at_risk = 1;
      end
      foreach (responses[tag])
      if (responses[tag].delivered == 0 && (port < 0 || responses[tag].port == port))
        responses[tag].at_risk = 1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Endpoint traffic and credit settings
  // ---------------------------------------------------------------------------

  hmk_top_model model;
  hmk_top_scoreboard scoreboard;

  hmk_top_packet tx_queue[BENCH_SLOTS][NUM_VCS][$];
  int unsigned credit_hold_percent[BENCH_SLOTS][NUM_VCS];
  bit credit_freeze[BENCH_SLOTS][NUM_VCS];
  int unsigned vc0_sequence[BENCH_SLOTS];
  int unsigned next_id;

  // Serializer faults, index 0 toward the router, 1 toward the endpoint
  int unsigned serdes_latency[2][BENCH_SLOTS];
  int unsigned serdes_flip_per_billion[2][BENCH_SLOTS];
  bit serdes_cut[2][BENCH_SLOTS];
  int unsigned serdes_drop_words[2][BENCH_SLOTS];
  link_word_t serdes_inject_word[2][BENCH_SLOTS][$];
  longint unsigned serdes_inject_cycle[2][BENCH_SLOTS][$];
  int unsigned serdes_flips[2][BENCH_SLOTS];
  int unsigned serdes_credit_flips[2][BENCH_SLOTS];
  bit serdes_out_credit_hit[2][BENCH_SLOTS];

  // Endpoint state and events
  int unsigned endpoint_replay_truncated[NUM_PORTS];
  int unsigned endpoint_tx_cut[NUM_PORTS];
  int unsigned endpoint_rx_close[NUM_PORTS];
  int unsigned endpoint_replay_unresolved[NUM_PORTS];
  int endpoint_count[BENCH_SLOTS][NUM_VCS];
  int unsigned endpoint_buffered[BENCH_SLOTS][NUM_VCS];
  bit endpoint_idle[BENCH_SLOTS];
  bit endpoint_up[BENCH_SLOTS];
  bit endpoint_restart[BENCH_SLOTS];
  bit endpoint_hold[BENCH_SLOTS][NUM_VCS];
  int unsigned endpoint_heartbeat_period[BENCH_SLOTS] = '{default: DEFAULT_HEARTBEAT_PERIOD};

  // Packets queued while risk_port is set may be lost: -1 every port, -2 none
  int risk_port;

  function automatic void reset_bench();
    model = new();
    scoreboard = new();
    next_id = 0;
    risk_port = -2;
    for (int p = 0; p < NUM_PORTS; p++) begin
      endpoint_replay_truncated[p] = 0;
      endpoint_tx_cut[p] = 0;
      endpoint_rx_close[p] = 0;
      endpoint_replay_unresolved[p] = 0;
    end
    for (int p = 0; p < BENCH_SLOTS; p++) begin
      vc0_sequence[p] = 0;
      endpoint_restart[p] = 0;
      endpoint_heartbeat_period[p] = DEFAULT_HEARTBEAT_PERIOD;
      for (int v = 0; v < NUM_VCS; v++) begin
        tx_queue[p][v].delete();
        credit_hold_percent[p][v] = 0;
        credit_freeze[p][v] = 0;
        endpoint_hold[p][v] = 0;
      end
      for (int d = 0; d < 2; d++) begin
        serdes_latency[d][p] = 2;
        serdes_flip_per_billion[d][p] = 0;
        serdes_cut[d][p] = 0;
        serdes_drop_words[d][p] = 0;
        serdes_inject_word[d][p].delete();
        serdes_inject_cycle[d][p].delete();
        serdes_flips[d][p] = 0;
        serdes_credit_flips[d][p] = 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Packet construction
  // ---------------------------------------------------------------------------

  function automatic hmk_top_packet make_packet(input int unsigned source, input int unsigned vc,
                                                input logic [31:0] header,
                                                input int unsigned length);
    hmk_top_packet packet;
    packet = new();
    packet.id = ID_FLAG | next_id;
    next_id++;
    packet.source = source;
    packet.vc = vc;
    packet.data.push_back({header, packet.id});
    for (int i = 1; i < length; i++) packet.data.push_back({packet.id, 8'(i), 24'($urandom)});
    if (vc == VC_CONTROL) begin
      packet.vc0_ordered  = 1;
      packet.vc0_sequence = vc0_sequence[source];
      vc0_sequence[source]++;
    end
    return packet;
  endfunction

  // Route with the model as configured now and queue at the source endpoint
  function automatic void send(hmk_top_packet packet);
    model.predict(packet);
    packet.queued_cycle = cycle;
    if (risk_port == -1 || risk_port == int'(packet.source)) packet.at_risk = 1;
    foreach (packet.legal_port[i]) if (risk_port == int'(packet.legal_port[i])) packet.at_risk = 1;
    scoreboard.add_packet(packet);
    tx_queue[packet.source][packet.vc].push_back(packet);
  endfunction

  function automatic int unsigned queued_flits(input int unsigned port);
    int unsigned count;
    count = 0;
    for (int v = 0; v < NUM_VCS; v++)
    foreach (tx_queue[port][v][i]) count += tx_queue[port][v][i].length();
    return count;
  endfunction

  function automatic int unsigned queued_packets(input int unsigned port, input int unsigned vc);
    return tx_queue[port][vc].size();
  endfunction

endpackage
