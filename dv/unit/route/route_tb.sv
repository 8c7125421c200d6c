// =============================================================================
// route_tb.sv
// Route units, table copy and cost order testbench
// =============================================================================

module route_tb;

  import hmk_pkg::*;

  localparam int TP = GROUP_SIZE;
  localparam int HALVES = 2;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NO_CYCLE = -1;

  localparam int REASON_RANGE = 0;
  localparam int REASON_INVALID = 1;
  localparam int REASON_UNCORRECT = 2;
  localparam int REASON_NO_PORT = 3;

  localparam int ERROR_NONE = 0;
  localparam int ERROR_SINGLE = 1;
  localparam int ERROR_DOUBLE = 2;

  localparam logic [1:0] CMD_READ = 2'd0;
  localparam logic [1:0] CMD_WRITE = 2'd1;
  localparam logic [1:0] CMD_CLONE = 2'd2;

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------

  logic  clk;
  logic  rst_n;
  int    cycle;
  int    errors;
  string test_name;
  int    seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR %s", cycle, message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  cfg_t                                 cfg_value;
  logic [NUM_PORTS-1:0]                 live;
  logic [NUM_PORTS-1:0]                 closing;
  logic [NUM_PORTS-1:0]                 closing_before;
  logic [NUM_PORTS-1:0][ESTIMATE_W-1:0] estimate;
  logic [NUM_PORTS-1:0][    HINT_W-1:0] hint;
  logic [NUM_PORTS-1:0][ NUM_PORTS-1:0] order;
  logic [NUM_PORTS-1:0][    COST_W-1:0] cost;

  hmk_cfg_if cfg_bus ();
  hmk_front_if front[TP] ();
  hmk_flit_if arrival[TP] ();
  hmk_lookup_if lookup[TP] ();
  hmk_route_if route[TP] ();
  hmk_timeout_if timeout[TP] ();
  hmk_table_access_if access ();

  assign cfg_bus.cfg         = cfg_value;
  assign cfg_bus.port_live   = live;
  assign cfg_bus.vc0_closing = closing;
  assign cfg_bus.vc0_inflow_hold = '0;
  assign cfg_bus.port_dead = '0;

  hmk_costorder u_costorder (
      .clk     (clk),
      .rst_n   (rst_n),
      .estimate(estimate),
      .hint    (hint),
      .cfg     (cfg_bus),
      .order   (order),
      .cost    (cost)
  );

  table_events_t table_events;
  logic          table_upset;

  hmk_table #(
      .GROUP(0)
  ) u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup         (lookup),
      .access         (access),
      .cfg            (cfg_bus),
      .events         (table_events),
      .upset_corrected(table_upset)
  );

  logic                      access_req;
  logic         [       1:0] access_cmd;
  logic         [DEST_W-1:0] access_row;
  logic                      access_epoch;
  route_entry_t              access_wdata;

  route_access_driver u_driver (
      .access(access),
      .req   (access_req),
      .cmd   (access_cmd),
      .row   (access_row),
      .epoch (access_epoch),
      .wdata (access_wdata)
  );

  // Flat copies of every port's interfaces
  logic          [TP-1:0][NUM_VCS-1:0]              f_valid;
  flit_word_t    [TP-1:0][NUM_VCS-1:0]              f_word;
  logic          [TP-1:0][NUM_VCS-1:0]              f_abort;
  logic          [TP-1:0]                           f_pop;
  logic          [TP-1:0][   VC_W-1:0]              f_pop_vc;
  logic          [TP-1:0]                           d_discard;
  logic          [TP-1:0][   VC_W-1:0]              d_discard_vc;
  logic          [TP-1:0][NUM_VCS-1:0]              r_valid;
  logic          [TP-1:0][NUM_VCS-1:0][ PORT_W-1:0] r_port;
  logic          [TP-1:0][NUM_VCS-1:0][NUM_VCS-1:0] r_mask;
  rewrite_t      [TP-1:0][NUM_VCS-1:0]              r_rewrite;
  logic          [TP-1:0][NUM_VCS-1:0]              r_ack;
  logic          [TP-1:0][NUM_VCS-1:0]              t_hold;
  route_events_t [TP-1:0]                           r_events;
  logic          [TP-1:0]                           r_upset;
  logic          [TP-1:0]                           l_req;
  logic          [TP-1:0]                           l_gnt;
  logic          [TP-1:0][ DEST_W-1:0]              l_dest;
  logic          [TP-1:0]                           l_epoch;
  logic          [TP-1:0][   VC_W-1:0]              l_vc;
  logic          [TP-1:0]                           l_rsp_valid;
  logic          [TP-1:0]                           l_rsp_cancel;
  logic          [TP-1:0][   VC_W-1:0]              l_rsp_vc;
  logic          [TP-1:0][        1:0]              l_rsp_status;
  route_entry_t  [TP-1:0]                           l_rsp_entry;

  for (genvar p = 0; p < TP; p++) begin : g_port
    assign front[p].valid      = f_valid[p];
    assign front[p].next_valid = '0;
    assign front[p].word       = f_word[p];
    assign front[p].index      = '0;
    assign front[p].empty      = '0;
    assign arrival[p].unchecked = 1'b0;
    assign arrival[p].valid    = 1'b0;
    assign arrival[p].vc       = '0;
    assign arrival[p].flit     = '0;
    assign front[p].abort      = f_abort[p];
    assign front[p].pop        = f_pop[p];
    assign front[p].pop_vc     = f_pop_vc[p];
    assign d_discard[p]        = front[p].discard;
    assign d_discard_vc[p]     = front[p].discard_vc;
    assign r_valid[p]          = route[p].valid;
    assign r_port[p]           = route[p].port;
    assign r_mask[p]           = route[p].vc_mask;
    assign r_rewrite[p]        = route[p].rewrite;
    assign route[p].ack        = r_ack[p];
    assign t_hold[p]           = timeout[p].hold;
    assign timeout[p].busy     = '0;
    assign timeout[p].forward  = '0;
    assign timeout[p].truncate = '0;
    assign l_req[p]            = lookup[p].req;
    assign l_gnt[p]            = lookup[p].gnt;
    assign l_dest[p]           = lookup[p].dest;
    assign l_epoch[p]          = lookup[p].epoch;
    assign l_vc[p]             = lookup[p].vc;
    assign l_rsp_valid[p]      = lookup[p].rsp_valid;
    assign l_rsp_cancel[p]     = lookup[p].rsp_cancel;
    assign l_rsp_vc[p]         = lookup[p].rsp_vc;
    assign l_rsp_status[p]     = lookup[p].rsp_status;
    assign l_rsp_entry[p]      = lookup[p].rsp_entry;

    hmk_route #(
        .PORT(p)
    ) u_route (
        .clk            (clk),
        .rst_n          (rst_n),
        .front          (front[p]),
        .arrival        (arrival[p]),
        .lookup         (lookup[p]),
        .route          (route[p]),
        .timeout        (timeout[p]),
        .cfg            (cfg_bus),
        .order          (order),
        .cost           (cost),
        .events         (r_events[p]),
        .upset_corrected(r_upset[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Reference code and table image
  // ---------------------------------------------------------------------------

  // Hsiao columns written out from the contract rule: odd weight of three or
  // more, by weight, then by value
  function automatic logic [ENTRY_CHECK_W-1:0] model_check(input route_entry_t entry);
    logic [ENTRY_CHECK_W-1:0] check;
    int column;
    check  = '0;
    column = 0;
    for (int weight = 3; weight <= ENTRY_CHECK_W; weight += 2) begin
      for (int value = 0; value < (1 << ENTRY_CHECK_W); value++) begin
        if ($countones(value) == weight && column < ENTRY_W) begin
          if (entry[column]) check ^= ENTRY_CHECK_W'(value);
          column++;
        end
      end
    end
    return check;
  endfunction

  function automatic entry_word_t model_word(input route_entry_t entry);
    return '{check: model_check(entry), entry: entry};
  endfunction

  route_entry_t   model_entry  [TABLE_ROWS][ HALVES];

  // Entry and status returned to the head now at the front, once checked
  bit             looked       [GROUP_SIZE][NUM_VCS];
  route_entry_t   looked_entry [GROUP_SIZE][NUM_VCS];
  lookup_status_e looked_status[GROUP_SIZE][NUM_VCS];
  int             model_error  [TABLE_ROWS][ HALVES];

  function automatic table_row_t ram_peek(input int row);
    if (row[0] == 1'b0) return table_row_t'(u_table.g_bank[0].u_ram.g_array.mem[row>>1]);
    return table_row_t'(u_table.g_bank[1].u_ram.g_array.mem[row>>1]);
  endfunction

  function automatic bit half_matches(input int row, input int half);
    table_row_t value;
    value = ram_peek(row);
    return (half == 0 ? value.epoch0 : value.epoch1) === model_word(model_entry[row][half]);
  endfunction

  task automatic ram_poke(input int row, input table_row_t value);
    if (row[0] == 1'b0) u_table.g_bank[0].u_ram.g_array.mem[row>>1] = value;
    else u_table.g_bank[1].u_ram.g_array.mem[row>>1] = value;
  endtask

  function automatic route_entry_t random_entry(input int valid_percent);
    route_entry_t entry;
    entry.valid       = ($urandom_range(99) < valid_percent);
    entry.vc0_port    = PORT_W'($urandom_range(NUM_PORTS - 1));
    entry.escape_port = PORT_W'($urandom_range(NUM_PORTS - 1));
    entry.minimal     = NUM_PORTS'({$urandom, $urandom});
    entry.nonminimal  = NUM_PORTS'({$urandom, $urandom}) & ~entry.minimal;
    if ($urandom_range(9) == 0) entry.minimal = '0;
    return entry;
  endfunction

  // Writes the image straight into both banks
  task automatic load_table(input int valid_percent);
    for (int row = 0; row < TABLE_ROWS; row++) begin
      for (int half = 0; half < HALVES; half++) begin
        model_entry[row][half] = random_entry(valid_percent);
        model_error[row][half] = ERROR_NONE;
      end
      ram_poke(
          row,
          '{epoch1: model_word(model_entry[row][1]), epoch0: model_word(model_entry[row][0])});
    end
  endtask

  // Flips bits of one half in place
  task automatic inject(input int row, input int half, input int kind);
    table_row_t value;
    int first;
    int second;
    value  = ram_peek(row);
    first  = $urandom_range($bits(entry_word_t) - 1);
    second = (first + 1 + $urandom_range($bits(entry_word_t) - 2)) % $bits(entry_word_t);
    if (half == 0) begin
      value.epoch0[first] = !value.epoch0[first];
      if (kind == ERROR_DOUBLE) value.epoch0[second] = !value.epoch0[second];
    end else begin
      value.epoch1[first] = !value.epoch1[first];
      if (kind == ERROR_DOUBLE) value.epoch1[second] = !value.epoch1[second];
    end
    ram_poke(row, value);
    model_error[row][half] = kind;
  endtask

  // ---------------------------------------------------------------------------
  // Management access
  // ---------------------------------------------------------------------------

  bit           write_pending;
  int           write_row;
  int           write_half;
  route_entry_t write_value;
  int           done_cycle;

  task automatic access_issue(input logic [1:0] cmd, input int row, input int half,
                              input route_entry_t value);
    @(negedge clk);
    while (access.busy) @(negedge clk);
    if (cmd == CMD_WRITE) begin
      write_pending = 1'b1;
      write_row     = row;
      write_half    = half;
      write_value   = value;
    end
    access_req   = 1'b1;
    access_cmd   = cmd;
    access_row   = DEST_W'(row);
    access_epoch = half[0];
    access_wdata = value;
    @(negedge clk);
    access_req = 1'b0;
    while (!access.done) @(negedge clk);
  endtask

  task automatic table_write(input int row, input int half, input route_entry_t value);
    access_issue(CMD_WRITE, row, half, value);
  endtask

  task automatic table_read_check(input int row, input int half);
    access_issue(CMD_READ, row, half, '0);
    if (model_error[row][half] == ERROR_DOUBLE) begin
      if (!access.rdata_uncorrectable)
        fail($sformatf("read row %0d.%0d not uncorrectable", row, half));
    end else begin
      if (access.rdata !== model_entry[row][half])
        fail($sformatf(
             "read row %0d.%0d got %h expected %h", row, half, access.rdata, model_entry[row][half]
             ));
      if (access.rdata_uncorrectable) fail($sformatf("read row %0d.%0d uncorrectable", row, half));
      if (access.rdata_corrected != (model_error[row][half] == ERROR_SINGLE))
        fail($sformatf("read row %0d.%0d corrected flag wrong", row, half));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Route reference
  // ---------------------------------------------------------------------------

  typedef struct {
    bit                 drop;
    int                 reason;
    int                 port;
    logic [NUM_VCS-1:0] mask;
    bit                 misroute;
    bit                 strip;
    bit                 stamp;
    bit                 epoch;
    bit                 table_addressed;
  } expect_t;

  function automatic bit stamping_port(input int p);
    return p == MGMT_PORT || cfg_value.edge_port[p];
  endfunction

  function automatic int model_cost(input int p);
    int value;
    value = int'(estimate[p]) + (int'(hint[p]) << cfg_value.cost_shift);
    return (value > 255) ? 255 : value;
  endfunction

  // Cheapest port of a set, ties to the lower number; -1 for an empty set
  function automatic int model_cheapest(input logic [NUM_PORTS-1:0] set);
    int best;
    best = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (set[p] && (best < 0 || model_cost(p) < model_cost(best))) best = p;
    end
    return best;
  endfunction

  // Named port if live, else the lowest live port of its link group
  function automatic int model_substitute(input int target);
    if (live[target]) return target;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (live[p] && cfg_value.link_group[p] == cfg_value.link_group[target]) return p;
    end
    return -1;
  endfunction

  // Link group of the VC0 port of a looked-up table head, or -1
  function automatic int closing_group(input int p, input int v);
    head_logical_t head;
    if (v != VC_CONTROL || packets[p][v].size() == 0 || !looked[p][v]) return -1;
    head = head_logical_t'(packets[p][v][0].header);
    if (head.path_mode || looked_status[p][v] != LOOKUP_OK) return -1;
    return int'(cfg_value.link_group[looked_entry[p][v].vc0_port]);
  endfunction

  // Link group of the live hop0 of a path VC0 head at the front, or -1
  function automatic int path_closing_group(input int p, input int v);
    head_path_t head;
    if (v != VC_CONTROL || packets[p][v].size() == 0 || flit_index[p][v] != 0) return -1;
    head = head_path_t'(packets[p][v][0].header);
    if (!head.path_mode || head.count == 0 || head.count > PATH_HOPS) return -1;
    if (int'(head.hop0) >= NUM_PORTS || !live[head.hop0]) return -1;
    return int'(cfg_value.link_group[head.hop0]);
  endfunction

  // A bulk head that has waited adds one to its minimal cost per four cycles
  function automatic expect_t model_route(input int p, input int v, input logic [63:0] header,
                                          input bit escaped, input int waited);
    expect_t result;
    head_path_t path_head;
    head_logical_t logical_head;
    route_entry_t entry;
    int epoch;
    int port;
    path_head    = head_path_t'(header);
    logical_head = head_logical_t'(header);
    result       = '{default: 0};
    if (path_head.path_mode) begin
      result.mask = NUM_VCS'(1) << v;
      if (path_head.count == 0) begin
        result.port = MGMT_PORT;
      end else if (path_head.count > PATH_HOPS || int'(path_head.hop0) >= NUM_PORTS
                   || !live[path_head.hop0]) begin
        result.drop   = 1;
        result.reason = REASON_NO_PORT;
      end else begin
        result.port  = path_head.hop0;
        result.strip = 1;
      end
      return result;
    end
    result.table_addressed = 1;
    result.stamp           = stamping_port(p);
    epoch                  = result.stamp ? cfg_value.active_epoch : logical_head.epoch;
    result.epoch           = epoch[0];
    if (int'(logical_head.dest) >= TABLE_ROWS) begin
      result.drop   = 1;
      result.reason = REASON_RANGE;
      return result;
    end
    if (looked[p][v] ? looked_status[p][v] == LOOKUP_UNCORRECT
        : model_error[logical_head.dest][epoch] == ERROR_DOUBLE) begin
      result.drop   = 1;
      result.reason = REASON_UNCORRECT;
      return result;
    end
    entry = looked[p][v] ? looked_entry[p][v] : model_entry[logical_head.dest][epoch];
    if (!entry.valid) begin
      result.drop   = 1;
      result.reason = REASON_INVALID;
      return result;
    end
    if (v == VC_CONTROL) begin
      port        = model_substitute(entry.vc0_port);
      result.mask = 4'b0001;
    end else begin
      logic [NUM_PORTS-1:0] minimal_set;
      logic [NUM_PORTS-1:0] nonminimal_set;
      int minimal_best;
      int nonminimal_best;
      minimal_set = entry.minimal & live;
      nonminimal_set = logical_head.misroute ? '0 : entry.nonminimal & live;
      minimal_set[p] = 1'b0;
      nonminimal_set[p] = 1'b0;
      minimal_best = model_cheapest(minimal_set);
      nonminimal_best = model_cheapest(nonminimal_set);
      if (v == VC_ESCAPE || escaped || (minimal_best < 0 && nonminimal_best < 0)) begin
        port        = model_substitute(entry.escape_port);
        result.mask = 4'b0010;
      end else if (nonminimal_best >= 0 && (minimal_best < 0 || model_cost(
              minimal_best
          ) + ((waited / 4 > 255) ? 255 : waited / 4) > model_cost(
              nonminimal_best
          ) + int'(cfg_value.nonminimal_bias))) begin
        port            = nonminimal_best;
        result.mask     = 4'b1100;
        result.misroute = 1;
      end else begin
        port        = minimal_best;
        result.mask = 4'b1100;
      end
    end
    if (port < 0) begin
      result.drop   = 1;
      result.reason = REASON_NO_PORT;
    end
    result.port = port;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic sources and allocator stand-in
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [63:0] header;
    int          length;
  } packet_t;

  packet_t packets                   [    TP] [NUM_VCS] [$];
  int      flit_index                [    TP] [NUM_VCS];
  bit      head_acked                [    TP] [NUM_VCS];
  int      valid_since               [    TP] [NUM_VCS];
  int      head_seen                 [    TP] [NUM_VCS];
  int      final_response_cycle      [    TP] [NUM_VCS];
  int      latency_min;
  int      latency_max;
  int      ack_delay_max;
  int      abort_percent;
  int      abort_count;
  bit      hold_adaptive_ack;
  bit      hold_control_ack;
  bit      lookup_error_expected;

  // Counters checked at the end of each test
  int      routed_count;
  int      dropped_count             [     4];
  int      expected_drop_count       [     4];
  int      event_drop_count          [     4];
  int      stamp_expected            [HALVES];
  int      stamp_seen                [HALVES];
  int      stamp_vc0_expected;
  int      stamp_vc0_seen;
  int      leave_expected            [HALVES];
  int      leave_seen                [HALVES];
  int      leave_vc0_expected;
  int      leave_vc0_seen;
  int      lookup_corrected_expected;
  int      lookup_corrected_seen;
  int      scrub_corrected_seen;
  int      scrub_uncorrectable_seen;
  int      clone_done_seen;
  int      clone_done_cycle;
  int      escape_count;
  bit      closed_seen               [    TP] [NUM_VCS];
  int      closed_release_count;
  int      nonminimal_count;
  int      grants_per_bank           [     2];
  int      hold_cycles;

  function automatic logic [63:0] logical_header(input int dest, input bit epoch,
                                                 input bit misroute);
    head_logical_t head;
    head          = '0;
    head.dest     = DEST_W'(dest);
    head.epoch    = epoch;
    head.misroute = misroute;
    head.user     = 16'($urandom);
    head.payload  = $urandom;
    return 64'(head);
  endfunction

  function automatic logic [63:0] path_header(input int count, input int hop0);
    head_path_t head;
    head           = '0;
    head.path_mode = 1'b1;
    head.count     = HOP_COUNT_W'(count);
    head.hop0      = HOP_W'(hop0);
    head.hop1      = HOP_W'($urandom);
    head.payload   = $urandom;
    return 64'(head);
  endfunction

  task automatic send(input int p, input int v, input logic [63:0] header, input int length);
    packets[p][v].push_back('{header: header, length: length});
  endtask

  function automatic flit_word_t flit_of(input int p, input int v);
    flit_word_t word;
    packet_t packet;
    word   = '0;
    packet = packets[p][v][0];
    if (flit_index[p][v] == 0) begin
      word.flit.data = packet.header;
      word.flit.kind = (packet.length == 1) ? KIND_SINGLE : KIND_HEAD;
    end else begin
      word.flit.data = {$urandom, $urandom};
      word.flit.kind = (flit_index[p][v] == packet.length - 1) ? KIND_TAIL : KIND_BODY;
    end
    return word;
  endfunction

  function automatic bit traffic_idle();
    for (int p = 0; p < TP; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (packets[p][v].size() != 0) return 0;
      end
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup monitor
  // ---------------------------------------------------------------------------

  typedef struct {
    int           vc;
    int           grant_cycle;
    int           row;
    int           half;
    bit           range;
    route_entry_t entry;
    int           error;
    bit           either;
    route_entry_t other;
    bit           orphan;
  } lookup_t;

  lookup_t      outstanding        [        TP] [$];
  int           cancel_cycle       [        TP];
  bit           clone_target_loose;
  bit           clone_target_half;
  route_entry_t clone_before       [TABLE_ROWS];

  task automatic check_response(input int p);
    int found;
    lookup_t item;
    found = -1;
    for (int i = 0; i < outstanding[p].size(); i++) begin
      if (outstanding[p][i].vc == int'(l_rsp_vc[p])) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("port %0d response for vc %0d without a lookup", p, l_rsp_vc[p]));
      return;
    end
    item = outstanding[p][found];
    if (l_rsp_cancel[p]) begin
      if (cycle != item.grant_cycle + 2) fail($sformatf("port %0d cancel at wrong cycle", p));
      if (item.error == ERROR_NONE && !lookup_error_expected)
        fail($sformatf("port %0d row %0d.%0d cancelled without an error", p, item.row, item.half));
      cancel_cycle[p] = cycle;
      return;
    end
    if (cancel_cycle[p] != NO_CYCLE) begin
      if (cycle != cancel_cycle[p] + 1)
        fail($sformatf("port %0d corrected response not one cycle after the cancel", p));
    end else if (cycle != item.grant_cycle + 2) begin
      fail($sformatf("port %0d response %0d cycles after the grant", p, cycle - item.grant_cycle));
    end else if (item.error != ERROR_NONE && !lookup_error_expected) begin
      fail($sformatf("port %0d row %0d.%0d error not cancelled", p, item.row, item.half));
    end
    cancel_cycle[p] = NO_CYCLE;
    if (!item.orphan) begin
      final_response_cycle[p][item.vc] = cycle;
      looked[p][item.vc] = 1;
      looked_entry[p][item.vc] = l_rsp_entry[p];
      looked_status[p][item.vc] = lookup_status_e'(l_rsp_status[p]);
    end
    if (item.range) begin
      if (l_rsp_status[p] != LOOKUP_RANGE) fail($sformatf("port %0d range status missing", p));
    end else if (item.error == ERROR_DOUBLE) begin
      if (l_rsp_status[p] != LOOKUP_UNCORRECT)
        fail($sformatf("port %0d row %0d.%0d not uncorrectable", p, item.row, item.half));
    end else begin
      bit match;
      match = l_rsp_entry[p] === item.entry || (item.either && l_rsp_entry[p] === item.other);
      if (!match)
        fail($sformatf(
             "port %0d row %0d.%0d entry %h expected %h (granted %0d)",
             p,
             item.row,
             item.half,
             l_rsp_entry[p],
             item.entry,
             item.grant_cycle
             ));
      if ((l_rsp_status[p] == LOOKUP_INVALID) == l_rsp_entry[p].valid)
        fail($sformatf("port %0d status does not follow the valid bit", p));
    end
    outstanding[p].delete(found);
  endtask

  task automatic record_grant(input int p);
    lookup_t item;
    packet_t packet;
    head_logical_t head;
    bit epoch;
    item = '{default: 0};
    if (packets[p][l_vc[p]].size() == 0 || flit_index[p][l_vc[p]] != 0) begin
      fail($sformatf("port %0d lookup for vc %0d without a head", p, l_vc[p]));
      return;
    end
    packet = packets[p][l_vc[p]][0];
    head   = head_logical_t'(packet.header);
    epoch  = stamping_port(p) ? cfg_value.active_epoch : head.epoch;
    if (head.path_mode) fail($sformatf("port %0d lookup for a path packet", p));
    if (l_dest[p] != head.dest || l_epoch[p] != epoch)
      fail($sformatf(
           "port %0d lookup dest %0d epoch %0d expected %0d %0d",
           p,
           l_dest[p],
           l_epoch[p],
           head.dest,
           epoch
           ));
    if (l_vc[p] == VC_CONTROL && cfg_value.vc0_hold && stamping_port(p))
      fail($sformatf("port %0d held VC0 head looked up", p));
    item.vc             = l_vc[p];
    granted[p][l_vc[p]] = 1;
    item.grant_cycle    = cycle;
    item.row            = l_dest[p];
    item.half           = l_epoch[p];
    item.range          = int'(l_dest[p]) >= TABLE_ROWS;
    if (!item.range) begin
      item.entry = model_entry[item.row][item.half];
      item.error = model_error[item.row][item.half];
      if (clone_target_loose && item.half == int'(clone_target_half)) begin
        item.either = 1;
        item.other  = clone_before[item.row];
      end
      if (item.error == ERROR_SINGLE) lookup_corrected_expected++;
    end
    grants_per_bank[l_dest[p][0]]++;
    outstanding[p].push_back(item);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle model
  // ---------------------------------------------------------------------------

  always @(posedge clk) closing_before <= closing;

  route_events_t expected_events[TP];
  bit            events_due     [TP];
  bit            run_checks;
  bit            granted        [TP] [NUM_VCS];
  int            removing       [TP] [NUM_VCS];
  bit            head_noted     [TP] [NUM_VCS];
  bit            offered_before [TP] [NUM_VCS];
  int            offered_port   [TP] [NUM_VCS];
  int            glitch_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < TP; p++) begin
        f_valid[p]  <= '0;
        f_abort[p]  <= '0;
        f_pop[p]    <= 1'b0;
        f_pop_vc[p] <= '0;
        r_ack[p]    <= '0;
        events_due[p]   = 0;
        cancel_cycle[p] = NO_CYCLE;
        outstanding[p].delete();
        for (int v = 0; v < NUM_VCS; v++) begin
          packets[p][v].delete();
          granted[p][v]     = 0;
          removing[p][v]    = 0;
          head_noted[p][v]  = 0;
          flit_index[p][v]  = 0;
          head_acked[p][v]  = 0;
          valid_since[p][v] = NO_CYCLE;
          looked[p][v]      = 0;
          closed_seen[p][v] = 0;
        end
      end
    end else if (run_checks) begin

      // Management write lands at done
      if (access.done && write_pending) begin
        model_entry[write_row][write_half] = write_value;
        model_error[write_row][write_half] = ERROR_NONE;
        write_pending = 1'b0;
        done_cycle    = cycle;
      end

      // Table events
      if (table_events.lookup_corrected) lookup_corrected_seen++;
      if (table_events.scrub_corrected) scrub_corrected_seen++;
      if (table_events.scrub_uncorrectable) scrub_uncorrectable_seen++;
      if (table_events.clone_done) begin
        clone_done_seen++;
        clone_done_cycle = cycle;
      end

      for (int p = 0; p < TP; p++) begin
        route_events_t seen;
        seen = r_events[p];

        // Route events one cycle after their cause
        if (events_due[p]) begin
          if (seen.drop_range || seen.drop_invalid || seen.drop_uncorrectable
              || seen.drop_no_port) begin
            if (seen.drop_range != expected_events[p].drop_range
                || seen.drop_invalid != expected_events[p].drop_invalid
                || seen.drop_uncorrectable != expected_events[p].drop_uncorrectable
                || seen.drop_no_port != expected_events[p].drop_no_port)
              fail($sformatf("port %0d drop events %b expected %b", p, seen, expected_events[p]));
          end else if (expected_events[p].drop_range || expected_events[p].drop_invalid
                       || expected_events[p].drop_uncorrectable
                       || expected_events[p].drop_no_port) begin
            fail($sformatf("port %0d drop event missing", p));
          end
        end
        if (seen.drop_range) event_drop_count[REASON_RANGE]++;
        if (seen.drop_invalid) event_drop_count[REASON_INVALID]++;
        if (seen.drop_uncorrectable) event_drop_count[REASON_UNCORRECT]++;
        if (seen.drop_no_port) event_drop_count[REASON_NO_PORT]++;
        if (seen.stamp) begin
          stamp_seen[seen.stamp_epoch]++;
          if (seen.stamp_vc0) stamp_vc0_seen++;
        end
        if (seen.leave) begin
          leave_seen[seen.leave_epoch]++;
          if (seen.leave_vc0) leave_vc0_seen++;
        end
        events_due[p] = 0;
        expected_events[p] = '0;

        // Lookups
        if (l_rsp_valid[p]) check_response(p);
        if (l_req[p] && l_gnt[p]) record_grant(p);

        // Hold
        for (int v = 0; v < NUM_VCS; v++) begin
          bit held;
          bit closing_may;
          bit closing_must;
          held = 0;
          if (v == VC_CONTROL && f_valid[p][v] && flit_index[p][v] == 0
              && !packets[p][v][0].header[63]
              && cfg_value.vc0_hold && stamping_port(
                  p
              ) && valid_since[p][v] == NO_CYCLE && !head_acked[p][v])
            held = 1;
          // A looked-up VC0 head waits while its group closes. The route
          // samples the closing a cycle ahead, so the hold must show for a
          // closing seen last cycle and may show for one seen this cycle.
          closing_may  = 0;
          closing_must = 0;
          if (closing_group(p, v) >= 0 && !head_acked[p][v]
              && cycle > final_response_cycle[p][v]) begin
            closing_may  = closing[closing_group(p, v)] || closing_before[closing_group(p, v)];
            closing_must = closing_before[closing_group(p, v)] && valid_since[p][v] == NO_CYCLE;
          end
          if (path_closing_group(p, v) >= 0 && valid_since[p][v] == NO_CYCLE && f_valid[p][v]) begin
            closing_may = closing_may || closing[path_closing_group(p, v)]
                || closing_before[path_closing_group(p, v)];
            if (closing_before[path_closing_group(p, v)] && closing[path_closing_group(p, v)]
                && r_valid[p][v])
              fail($sformatf("port %0d path VC0 head routed into a closing group", p));
          end
          if (t_hold[p][v] && closing_may) closed_seen[p][v] = 1;
          if (closing_must && !t_hold[p][v])
            fail($sformatf("port %0d VC0 head not held while its group closes", p));
          if (t_hold[p][v] && !held && !closing_may)
            fail($sformatf("port %0d vc %0d hold without cause", p, v));
          if (held && !t_hold[p][v] && outstanding[p].size() == 0)
            fail($sformatf("port %0d VC0 head not held", p));
          if (t_hold[p][v]) hold_cycles++;
        end

        // Route results
        for (int v = 0; v < NUM_VCS; v++) begin
          if (r_valid[p][v]) begin
            expect_t expected;
            bit escaped;
            if (packets[p][v].size() == 0 || flit_index[p][v] != 0 || head_acked[p][v]) begin
              fail($sformatf("port %0d vc %0d route valid without a head", p, v));
              continue;
            end
            if (valid_since[p][v] == NO_CYCLE) begin
              valid_since[p][v] = cycle;
              if (looked[p][v]) begin
                int latency;
                latency = cycle - head_seen[p][v];
                if (closed_seen[p][v]) begin
                  if (closing[closing_group(p, v)])
                    fail($sformatf("port %0d VC0 routed into a closing group", p));
                  closed_release_count++;
                end else if (cycle != final_response_cycle[p][v] + 1)
                  fail($sformatf(
                       "port %0d vc %0d route valid %0d cycles after the row",
                       p,
                       v,
                       cycle - final_response_cycle[p][v]
                       ));
                if (latency < latency_min) latency_min = latency;
                if (latency > latency_max) latency_max = latency;
              end
            end
            escaped  = (cycle - valid_since[p][v]) >= int'(cfg_value.escape_wait);
            expected = model_route(p, v, packets[p][v][0].header, escaped,
                                   cycle - valid_since[p][v]);
            // A VC0 head offered before its group closed keeps its port
            if (v == VC_CONTROL && closing_group(p, v) >= 0 && offered_before[p][v]
                && (closing[closing_group(p, v)] || closing_before[closing_group(p, v)])) begin
              expected.drop = 0;
              expected.port = offered_port[p][v];
            end
            if (expected.drop) begin
              fail($sformatf(
                   "port %0d vc %0d routed, expected drop reason %0d", p, v, expected.reason));
            end else if (int'(r_port[p][v]) != expected.port || r_mask[p][v] != expected.mask
                         || r_rewrite[p][v].set_misroute != expected.misroute
                         || r_rewrite[p][v].strip != expected.strip
                         || r_rewrite[p][v].stamp != expected.stamp
                         || (expected.stamp && r_rewrite[p][v].epoch != expected.epoch)) begin
              fail($sformatf(
                   "port %0d vc %0d header %h got port %0d mask %b rewrite %b",
                   p,
                   v,
                   packets[p][v][0].header,
                   r_port[p][v],
                   r_mask[p][v],
                   r_rewrite[p][v]
                   ));
              fail($sformatf(
                   "expected port %0d mask %b misroute %0d strip %0d stamp %0d epoch %0d",
                   expected.port,
                   expected.mask,
                   expected.misroute,
                   expected.strip,
                   expected.stamp,
                   expected.epoch
                   ));
            end
            offered_before[p][v] = 1;
            offered_port[p][v]   = int'(r_port[p][v]);
            if (r_ack[p][v]) begin
              head_acked[p][v] = 1;
              routed_count++;
              if (r_mask[p][v] == 4'b0010 && v >= VC_ADAPTIVE_A) escape_count++;
              if (r_rewrite[p][v].set_misroute) nonminimal_count++;
            end
          end else begin
            offered_before[p][v] = 0;
            if (r_ack[p][v]) fail($sformatf("port %0d vc %0d testbench acked without valid", p, v));
          end
        end

        // Aborted heads leave the front
        for (int v = 0; v < NUM_VCS; v++) begin
          if (f_abort[p][v]) begin
            head_logical_t head;
            head = head_logical_t'(packets[p][v][0].header);
            if (granted[p][v] && !head.path_mode && !stamping_port(p)) begin
              leave_expected[head.epoch]++;
              if (v == VC_CONTROL) leave_vc0_expected++;
            end
            granted[p][v] = 0;
            head_noted[p][v] = 0;
            void'(packets[p][v].pop_front());
            flit_index[p][v] = 0;
            head_acked[p][v] = 0;
            valid_since[p][v] = NO_CYCLE;
            looked[p][v] = 0;
            closed_seen[p][v] = 0;
            closed_seen[p][v] = 0;
            abort_count++;
            foreach (outstanding[p][i]) if (outstanding[p][i].vc == v) outstanding[p][i].orphan = 1;
          end
        end

        // Pop and discard
        if (f_pop[p]) begin
          int v;
          v = f_pop_vc[p];
          if (flit_index[p][v] == 0) begin
            packet_t packet;
            head_logical_t head;
            packet = packets[p][v][0];
            head   = head_logical_t'(packet.header);
            if (!head.path_mode && stamping_port(p)) begin
              expected_events[p].stamp = 1;
              stamp_expected[cfg_value.active_epoch]++;
              if (v == VC_CONTROL) stamp_vc0_expected++;
            end
            valid_since[p][v] = NO_CYCLE;
            granted[p][v] = 0;
          end
          flit_index[p][v]++;
          looked[p][v] = 0;
          closed_seen[p][v] = 0;
          if (flit_index[p][v] == packets[p][v][0].length) begin
            void'(packets[p][v].pop_front());
            flit_index[p][v] = 0;
            head_acked[p][v] = 0;
            head_noted[p][v] = 0;
          end
        end
        if (d_discard[p]) begin
          int v;
          v = d_discard_vc[p];
          if (packets[p][v].size() == 0 || flit_index[p][v] != 0 || head_acked[p][v]) begin
            fail($sformatf("port %0d vc %0d discard without a head", p, v));
          end else begin
            expect_t expected;
            expected = model_route(p, v, packets[p][v][0].header, 1'b0, 0);
            if (!expected.drop) begin
              fail($sformatf(
                   "port %0d vc %0d header %h dropped, expected port %0d",
                   p,
                   v,
                   packets[p][v][0].header,
                   expected.port
                   ));
            end else begin
              dropped_count[expected.reason]++;
              expected_events[p].drop_range         = expected.reason == REASON_RANGE;
              expected_events[p].drop_invalid       = expected.reason == REASON_INVALID;
              expected_events[p].drop_uncorrectable = expected.reason == REASON_UNCORRECT;
              expected_events[p].drop_no_port       = expected.reason == REASON_NO_PORT;
              if (expected.table_addressed && !expected.stamp) begin
                expected_events[p].leave       = 1;
                expected_events[p].leave_epoch = expected.epoch;
                expected_events[p].leave_vc0   = v == VC_CONTROL;
                leave_expected[expected.epoch]++;
                if (v == VC_CONTROL) leave_vc0_expected++;
              end
            end
            void'(packets[p][v].pop_front());
            flit_index[p][v] = 0;
            valid_since[p][v] = NO_CYCLE;
            looked[p][v] = 0;
            closed_seen[p][v] = 0;
            closed_seen[p][v] = 0;
            granted[p][v] = 0;
            head_noted[p][v] = 0;
          end
          events_due[p] = 1;
        end
        if (f_pop[p]) events_due[p] = 1;

        // Next cycle: ack, pop and front
        begin
          logic [NUM_VCS-1:0] ack_next;
          logic [NUM_VCS-1:0] glitch;
          int pop_choice;
          ack_next   = '0;
          pop_choice = -1;
          for (int v = 0; v < NUM_VCS; v++) begin
            glitch[v] = glitch_percent != 0 && $urandom_range(99) < glitch_percent;
          end
          for (int v = 0; v < NUM_VCS; v++) begin
            if (r_valid[p][v] && !r_ack[p][v] && !f_abort[p][v] && removing[p][v] == 0
                && !head_acked[p][v]
                && packets[p][v].size() != 0) begin
              bit adaptive_wait;
              adaptive_wait = (hold_adaptive_ack && v >= VC_ADAPTIVE_A && r_mask[p][v] == 4'b1100)
                  || (hold_control_ack && v == VC_CONTROL);
              if (!adaptive_wait && $urandom_range(ack_delay_max) == 0) ack_next[v] = 1'b1;
            end
          end
          for (int k = 0; k < NUM_VCS; k++) begin
            int v;
            v = (cycle + k) % NUM_VCS;
            if (pop_choice < 0 && packets[p][v].size() != 0 && !removing[p][v] && !glitch[v]
                && (head_acked[p][v] || ack_next[v])
                && !(flit_index[p][v] == 0 && !ack_next[v] && !head_acked[p][v]))
              pop_choice = v;
          end
          // An abort comes one cycle after the buffer starts removing the packet,
          // and the front is invalid in both cycles
          for (int v = 0; v < NUM_VCS; v++) begin
            f_abort[p][v] <= 1'b0;
            if (removing[p][v] == 1) begin
              f_abort[p][v] <= 1'b1;
              removing[p][v] = 2;
            end else if (removing[p][v] == 2) begin
              removing[p][v] = 0;
            end else if (abort_percent != 0 && packets[p][v].size() != 0
                         && flit_index[p][v] == 0 && !head_acked[p][v] && !ack_next[v]
                         && pop_choice != v && !(d_discard[p] && d_discard_vc[p] == v)
                         && $urandom_range(
                    99
                ) < abort_percent) begin
              removing[p][v] = 1;
            end
          end
          r_ack[p]    <= ack_next;
          f_pop[p]    <= pop_choice >= 0;
          f_pop_vc[p] <= VC_W'((pop_choice >= 0) ? pop_choice : 0);
          for (int v = 0; v < NUM_VCS; v++) begin
            if (packets[p][v].size() != 0 && removing[p][v] == 0 && !glitch[v]) begin
              if (flit_index[p][v] == 0 && !head_noted[p][v]) begin
                head_seen[p][v]  = cycle + 1;
                head_noted[p][v] = 1;
              end
              f_valid[p][v] <= 1'b1;
              f_word[p][v]  <= flit_of(p, v);
            end else begin
              f_valid[p][v] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain(input int limit);
    int start;
    start = cycle;
    @(negedge clk);
    while (!traffic_idle()) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail("traffic did not drain");
        return;
      end
    end
    idle(4);
  endtask

  task automatic default_config();
    cfg_value                 = '0;
    cfg_value.port_enable     = '1;
    cfg_value.escape_wait     = DEFAULT_ESCAPE_WAIT;
    cfg_value.cost_shift      = DEFAULT_COST_SHIFT;
    cfg_value.nonminimal_bias = DEFAULT_NONMINIMAL_BIAS;
    cfg_value.scrub_interval  = '0;
    cfg_value.maint_wait      = DEFAULT_MAINT_WAIT;
    cfg_value.edge_port       = NUM_PORTS'(8'b0000_0110);
    for (int p = 0; p < NUM_PORTS; p++) cfg_value.link_group[p] = PORT_W'(p / 2);
    live = '1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      estimate[p] = ESTIMATE_W'($urandom);
      hint[p]     = HINT_W'($urandom);
    end
  endtask

  function automatic int random_dest(input int range_percent);
    if (TABLE_ROWS < (1 << DEST_W) && $urandom_range(99) < range_percent)
      return TABLE_ROWS + $urandom_range((1 << DEST_W) - TABLE_ROWS - 1);
    return $urandom_range(TABLE_ROWS - 1);
  endfunction

  // Random mix of logical and path heads on every port and VC
  task automatic random_traffic(input int count, input int path_percent, input int range_percent,
                                input int max_length);
    for (int i = 0; i < count; i++) begin
      int p;
      int v;
      logic [63:0] header;
      p = $urandom_range(TP - 1);
      v = $urandom_range(NUM_VCS - 1);
      if ($urandom_range(99) < path_percent) begin
        header = path_header($urandom_range(7), $urandom_range((1 << HOP_W) - 1) % (NUM_PORTS + 4));
      end else begin
        header = logical_header(random_dest(range_percent), 1'($urandom), ($urandom_range(3) == 0));
      end
      send(p, v, header, 1 + $urandom_range(max_length - 1));
    end
  endtask

  task automatic new_costs();
    for (int p = 0; p < NUM_PORTS; p++) begin
      estimate[p] = ESTIMATE_W'($urandom);
      hint[p]     = HINT_W'($urandom);
    end
    cfg_value.cost_shift      = 3'($urandom);
    cfg_value.nonminimal_bias = COST_W'($urandom_range(40));
    idle(4);
  endtask

  // ---------------------------------------------------------------------------
  // Upset injection
  // ---------------------------------------------------------------------------

  // A flip is forced into one copy or one stored bit at a falling edge and
  // released at once, so the register keeps the flipped value until the next
  // rising edge rewrites it.
  localparam int GROUP_ROUTE_VC = 0;
  localparam int GROUP_ROUTE_BACKLOG = 1;
  localparam int GROUP_ROUTE_EVENTS = 2;
  localparam int GROUP_TABLE_CONTROL = 3;
  localparam int GROUP_TABLE_BANK = 4;
  localparam int GROUP_TABLE_EVENTS = 5;
  localparam int VOTED_GROUPS = 6;

  event         flip_event;
  int           flip_group;
  int           flip_port;
  int           flip_index;
  int           flip_copy;
  int           flip_bit;
  logic [511:0] flip_value;
  bit           flip_enable;
  event         held_event;
  int           held_bank;
  int           held_half;
  int           held_bit;
  logic [511:0] held_value;
  int           flips_voted;
  int           flips_held;
  int           upsets_seen;

  `define ROUTE_TB_FLIP(TARGET) \
    begin \
      flip_value = 512'(TARGET) ^ (512'(1) << (flip_bit % $bits(TARGET))); \
      force TARGET = flip_value[$bits(TARGET)-1:0]; \
      #1; \
      release TARGET; \
    end

  `define ROUTE_TB_HELD_FLIP(TARGET) \
    begin \
      held_value = 512'(TARGET) ^ (512'(1) << (held_bit % $bits(TARGET))); \
      force TARGET = held_value[$bits(TARGET)-1:0]; \
      #1; \
      release TARGET; \
    end

  `define ROUTE_TB_FLIP_COPY(BASE) \
    case (flip_copy) \
      0: `ROUTE_TB_FLIP(BASE.copy_q[0]) \
      1: `ROUTE_TB_FLIP(BASE.copy_q[1]) \
      default: `ROUTE_TB_FLIP(BASE.copy_q[2]) \
    endcase

  for (genvar p = 0; p < TP; p++) begin : g_flip_port
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_flip_vc
      always @(flip_event) begin
        if (flip_group == GROUP_ROUTE_VC && flip_port == p && flip_index == v)
          `ROUTE_TB_FLIP_COPY(g_port[p].u_route.g_vc[v].u_state)
      end
    end

    always @(flip_event) begin
      if (flip_port == p && flip_group == GROUP_ROUTE_BACKLOG)
        `ROUTE_TB_FLIP_COPY(g_port[p].u_route.u_backlog)
      if (flip_port == p && flip_group == GROUP_ROUTE_EVENTS)
        `ROUTE_TB_FLIP_COPY(g_port[p].u_route.u_events)
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_flip_bank
    always @(flip_event) begin
      if (flip_group == GROUP_TABLE_BANK && flip_index == b)
        `ROUTE_TB_FLIP_COPY(u_table.g_bank[b].u_state)
    end

    always @(held_event) begin
      if (held_bank == b) begin
        if (held_half == 0) `ROUTE_TB_HELD_FLIP(u_table.g_bank[b].u_row.held_raw_q[0])
        else `ROUTE_TB_HELD_FLIP(u_table.g_bank[b].u_row.held_raw_q[1])
      end
    end
  end

  always @(flip_event) begin
    if (flip_group == GROUP_TABLE_CONTROL) `ROUTE_TB_FLIP_COPY(u_table.u_control)
    if (flip_group == GROUP_TABLE_EVENTS) `ROUTE_TB_FLIP_COPY(u_table.u_events)
  end

  int flips_in_group[VOTED_GROUPS];
  int upsets_route;
  int upsets_table;

  always @(posedge clk) begin
    if (rst_n) begin
      upsets_seen += $countones(r_upset) + int'(table_upset);
      upsets_route += $countones(r_upset);
      upsets_table += int'(table_upset);
    end
  end

  // One voted flip every 4 to 40 cycles while enabled
  initial begin
    forever begin
      @(negedge clk);
      if (flip_enable && rst_n) begin
        repeat ($urandom_range(3, 39)) @(negedge clk);
        if (flip_enable && rst_n) begin
          flip_group = $urandom_range(VOTED_GROUPS - 1);
          flip_port = $urandom_range(TP - 1);
          flip_index = (flip_group == GROUP_ROUTE_VC) ? $urandom_range(NUM_VCS - 1) :
              $urandom_range(1);
          flip_copy = $urandom_range(2);
          flip_bit = $urandom_range(1 << 30);
          flips_voted++;
          flips_in_group[flip_group]++;
          ->flip_event;
        end
      end
    end
  end

  // A held row is flipped only while its bank writes it back
  bit held_enable;

  initial begin
    forever begin
      @(negedge clk);
      if (held_enable) begin
        for (int b = 0; b < 2; b++) begin
          int state;
          int row;
          if (b == 0) begin
            state = int'(u_table.g_bank[0].state_q);
            row   = 2 * int'(u_table.g_bank[0].op_row_q);
          end else begin
            state = int'(u_table.g_bank[1].state_q);
            row   = 2 * int'(u_table.g_bank[1].op_row_q) + 1;
          end

          // The half that already holds an injected error is left alone, so
          // the row never carries two errors in one half
          if (state == 4 && $urandom_range(1) == 0) begin
            held_bank = b;
            held_half = (model_error[row][0] != ERROR_NONE) ? 1 : 0;
            held_bit  = $urandom_range(1 << 30);
            flips_held++;
            ->held_event;
            #2;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_basic();
    load_table(90);
    for (int phase = 0; phase < 6; phase++) begin
      new_costs();
      cfg_value.active_epoch = phase[0];
      cfg_value.edge_port    = NUM_PORTS'($urandom) & ~NUM_PORTS'(1);
      random_traffic(400, 20, 5, 6);
      drain(20000);
    end
    if (routed_count < 1000) fail($sformatf("only %0d packets routed", routed_count));
  endtask

  task automatic test_drops();
    int double_rows[$];
    load_table(60);
    for (int i = 0; i < 24; i++) begin
      double_rows.push_back($urandom_range(TABLE_ROWS - 1));
      inject(double_rows[i], i % 2, ERROR_DOUBLE);
    end
    for (int phase = 0; phase < 4; phase++) begin
      new_costs();
      live = NUM_PORTS'({$urandom, $urandom}) | NUM_PORTS'(1);
      random_traffic(400, 30, 15, 4);
      foreach (double_rows[i]) begin
        send($urandom_range(TP - 1), $urandom_range(NUM_VCS - 1), logical_header(
             double_rows[i], 1'($urandom), 1'b0), 2);
      end
      drain(20000);
    end
    for (int reason = 0; reason < 4; reason++) begin
      if (TABLE_ROWS < (1 << DEST_W) || reason != REASON_RANGE)
        if (dropped_count[reason] == 0) fail($sformatf("no drop of reason %0d", reason));
    end
  endtask

  task automatic test_link_group();
    route_entry_t entry;
    load_table(100);
    for (int round = 0; round < 40; round++) begin
      int row;
      row = $urandom_range(TABLE_ROWS - 1);
      for (int p = 0; p < NUM_PORTS; p++) cfg_value.link_group[p] = PORT_W'($urandom_range(3));
      live = NUM_PORTS'({$urandom, $urandom});
      if (round % 4 == 0) begin
        entry = model_entry[row][0];
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (cfg_value.link_group[p] == cfg_value.link_group[entry.vc0_port]) live[p] = 1'b0;
        end
      end
      idle(3);
      for (int p = 0; p < TP; p++) begin
        send(p, VC_CONTROL, logical_header(row, 1'b0, 1'b0), 2);
        send(p, VC_ESCAPE, logical_header(row, 1'b0, 1'b0), 2);
      end
      drain(2000);
    end
    if (dropped_count[REASON_NO_PORT] == 0) fail("no group without a live port");
  endtask

  task automatic test_adaptive();
    load_table(100);
    for (int row = 0; row < TABLE_ROWS; row++) begin
      for (int half = 0; half < HALVES; half++) begin
        model_entry[row][half].minimal = NUM_PORTS'({$urandom, $urandom})
            | (NUM_PORTS'(1) << (row % NUM_PORTS));
        model_entry[row][half].nonminimal = NUM_PORTS'({$urandom, $urandom})
            & ~model_entry[row][half].minimal;
      end
      ram_poke(
          row,
          '{epoch1: model_word(model_entry[row][1]), epoch0: model_word(model_entry[row][0])});
    end
    for (int phase = 0; phase < 12; phase++) begin
      new_costs();
      if (phase % 3 == 0) live = NUM_PORTS'({$urandom, $urandom});
      else live = '1;
      for (int i = 0; i < 200; i++) begin
        send($urandom_range(TP - 1), VC_ADAPTIVE_A + $urandom_range(1), logical_header(
             $urandom_range(TABLE_ROWS - 1), 1'($urandom), ($urandom_range(2) == 0)),
             1 + $urandom_range(3));
      end
      drain(20000);
    end
    if (nonminimal_count == 0) fail("no non-minimal choice");

    // Bias boundary: one minimal and one non-minimal port, costs a step apart
    live = '1;
    for (int round = 0; round < 48; round++) begin
      int row;
      int minimal_port;
      int nonminimal_port;
      int step;
      route_entry_t entry;
      row              = $urandom_range(TABLE_ROWS - 1);
      minimal_port     = 1 + $urandom_range(NUM_PORTS - 2);
      nonminimal_port  = 1 + (minimal_port + $urandom_range(NUM_PORTS - 3)) % (NUM_PORTS - 1);
      step             = round % 3 - 1;
      entry            = model_entry[row][0];
      entry.valid      = 1'b1;
      entry.minimal    = NUM_PORTS'(1) << minimal_port;
      entry.nonminimal = NUM_PORTS'(1) << nonminimal_port;
      table_write(row, 0, entry);
      cfg_value.nonminimal_bias = COST_W'($urandom_range(20));
      cfg_value.cost_shift      = '0;
      for (int p = 0; p < NUM_PORTS; p++) hint[p] = '0;
      estimate[nonminimal_port] = ESTIMATE_W'($urandom_range(20));
      estimate[minimal_port] = ESTIMATE_W'(int'(estimate[nonminimal_port])
                                           + int'(cfg_value.nonminimal_bias) + step);
      idle(4);
      send(0, VC_ADAPTIVE_A, logical_header(row, 1'b0, 1'b0), 1);
      drain(1000);
    end
  endtask

  task automatic test_escape();
    load_table(100);
    hold_adaptive_ack = 1;
    for (int phase = 0; phase < 4; phase++) begin
      new_costs();
      cfg_value.escape_wait = TIMEOUT_W'((phase == 0) ? 0 : 1 + $urandom_range(40));
      idle(2);
      for (int i = 0; i < 60; i++) begin
        send($urandom_range(TP - 1), VC_ADAPTIVE_A + $urandom_range(1), logical_header(
             $urandom_range(TABLE_ROWS - 1), 1'($urandom), 1'b0), 2);
      end
      drain(40000);
    end
    if (escape_count < 200) fail($sformatf("only %0d escapes", escape_count));
  endtask

  task automatic test_path();
    load_table(100);
    for (int phase = 0; phase < 4; phase++) begin
      live = NUM_PORTS'({$urandom, $urandom});
      idle(2);
      for (int i = 0; i < 300; i++) begin
        send($urandom_range(TP - 1), $urandom_range(NUM_VCS - 1), path_header(
             (i % 7 == 0) ? 0 : 1 + $urandom_range(6), $urandom_range((1 << HOP_W) - 1)),
             1 + $urandom_range(3));
      end
      drain(20000);
    end
    if (dropped_count[REASON_NO_PORT] == 0) fail("no bad hop dropped");
  endtask

  task automatic test_hold();
    int before_count;
    load_table(100);
    cfg_value.edge_port = NUM_PORTS'(8'b0000_0110);
    cfg_value.vc0_hold = 1'b1;
    cfg_value.active_epoch = 1'b1;
    idle(2);
    // Path heads pass the hold; the logical head behind them waits
    for (int p = 0; p < TP; p++) begin
      send(p, VC_CONTROL, path_header(1, (p + 1) % NUM_PORTS), 2);
      send(p, VC_CONTROL, logical_header($urandom_range(TABLE_ROWS - 1), 1'b0, 1'b0), 3);
    end
    idle(200);
    for (int p = 0; p < TP; p++) begin
      int expected_left;
      expected_left = stamping_port(p) ? 1 : 0;
      if (packets[p][VC_CONTROL].size() != expected_left)
        fail($sformatf(
             "port %0d VC0 holds %0d packets, expected %0d",
             p,
             packets[p][VC_CONTROL].size(),
             expected_left
             ));
    end
    if (hold_cycles < 3 * 150) fail($sformatf("hold asserted for %0d port cycles", hold_cycles));
    before_count = routed_count;
    cfg_value.vc0_hold = 1'b0;
    drain(2000);
    if (routed_count - before_count != 3) fail("held heads not routed after release");
  endtask

  // Writes chase the scrub pointer, so scrub write-backs meet writes of the
  // same row. The pointer only steers the stimulus.
  task automatic test_race();
    int rows[$];
    int overlap_cycles;
    load_table(100);
    cfg_value.scrub_interval = 1;
    cfg_value.edge_port      = '0;
    fork
      begin : watch
        forever begin
          @(negedge clk);
          if (u_table.command_valid_q && u_table.scrub_pending_q
              && u_table.command_row_q == u_table.scrub_row_q)
            overlap_cycles++;
        end
      end
    join_none
    for (int round = 0; round < 400; round++) begin
      int row;
      table_row_t current;
      row = (int'(u_table.scrub_row_q) + $urandom_range(3)) % TABLE_ROWS;
      rows.push_back(row);
      current = ram_peek(row);
      if (current.epoch1 === model_word(model_entry[row][1])) inject(row, 1, ERROR_SINGLE);
      for (int i = 0; i < 6; i++) begin
        int target;
        target = (i < 3) ? row : rows[$urandom_range(rows.size()-1)];
        send($urandom_range(TP - 1), $urandom_range(NUM_VCS - 1), logical_header(target, 1'b0, 1'b0
             ), 1 + $urandom_range(2));
      end
      idle($urandom_range(3));
      table_write(row, 0, random_entry(95));
    end
    drain(20000);
    idle(8 * TABLE_ROWS + 100);
    cfg_value.scrub_interval = 0;
    disable fork;
    foreach (rows[i]) begin
      model_error[rows[i]][1] = ERROR_NONE;
      table_read_check(rows[i], 0);
      table_read_check(rows[i], 1);
    end
    $display("scrub corrections %0d, cycles with a write and a scrub of one row pending %0d",
             scrub_corrected_seen, overlap_cycles);
    if (scrub_corrected_seen == 0) fail("scrubber never corrected a row");
    if (overlap_cycles == 0) fail("no write met a scrub of its row");
  endtask

  task automatic test_ecc();
    int single_rows[$];
    int double_rows[$];
    int mixed_rows[$];
    int corrected_before;
    load_table(100);
    cfg_value.edge_port = '0;
    for (int i = 0; i < 20; i++) begin
      int row;
      row = i * (TABLE_ROWS / 20);
      if (i % 2 == 0) begin
        inject(row, i % 4 == 0 ? 0 : 1, ERROR_SINGLE);
        single_rows.push_back(row);
      end else begin
        inject(row, i % 4 == 1 ? 0 : 1, ERROR_DOUBLE);
        double_rows.push_back(row);
      end
    end

    // A double error beside a single one, so the scrubber writes the row back
    for (int i = 0; i < 4; i++) begin
      int row;
      row = i * (TABLE_ROWS / 20) + 1;
      inject(row, i % 2, ERROR_DOUBLE);
      inject(row, 1 - i % 2, ERROR_SINGLE);
      mixed_rows.push_back(row);
    end
    idle(2);

    // Correct and repeat on lookup
    for (int round = 0; round < 3; round++) begin
      foreach (single_rows[i]) begin
        send($urandom_range(TP - 1), $urandom_range(NUM_VCS - 1), logical_header(
             single_rows[i], 1'($urandom), 1'b0), 2);
      end
      foreach (double_rows[i]) begin
        send($urandom_range(TP - 1), $urandom_range(NUM_VCS - 1), logical_header(
             double_rows[i], 1'($urandom), 1'b0), 2);
      end
      drain(5000);
    end
    idle(4);
    if (lookup_corrected_seen != lookup_corrected_expected)
      fail($sformatf(
           "lookup corrections %0d expected %0d", lookup_corrected_seen, lookup_corrected_expected
           ));
    if (lookup_corrected_expected == 0) fail("no lookup met a single error");

    // Management reads see the same errors
    foreach (single_rows[i]) begin
      table_read_check(single_rows[i], 0);
      table_read_check(single_rows[i], 1);
    end

    // One scrub pass repairs every single error and keeps double errors
    cfg_value.scrub_interval = 2;
    idle(8 * TABLE_ROWS + 200);
    cfg_value.scrub_interval = 0;
    idle(10);
    if (scrub_corrected_seen != single_rows.size() + mixed_rows.size())
      fail($sformatf(
           "scrub corrected %0d rows, expected %0d",
           scrub_corrected_seen,
           single_rows.size() + mixed_rows.size()
           ));
    if (scrub_uncorrectable_seen < double_rows.size() + mixed_rows.size())
      fail($sformatf(
           "scrub found %0d uncorrectable rows, expected at least %0d",
           scrub_uncorrectable_seen,
           double_rows.size() + mixed_rows.size()
           ));

    // The double half stays detectable after the write-back
    foreach (mixed_rows[i]) begin
      table_row_t value;
      int row;
      row   = mixed_rows[i];
      value = ram_peek(row);
      if ((i % 2 == 0 ? value.epoch1 : value.epoch0) !== model_word(model_entry[row][1-i%2]))
        fail($sformatf("row %0d single half not repaired", row));
      model_error[row][1-i%2] = ERROR_NONE;
      table_read_check(row, 0);
      table_read_check(row, 1);
    end
    foreach (single_rows[i]) begin
      table_row_t value;
      int row;
      row   = single_rows[i];
      value = ram_peek(row);
      if (!half_matches(row, 0) || !half_matches(row, 1))
        fail($sformatf("row %0d not repaired by the scrubber", row));
      model_error[row][0] = ERROR_NONE;
      model_error[row][1] = ERROR_NONE;
    end
    foreach (double_rows[i]) begin
      if (model_error[double_rows[i]][0] == ERROR_DOUBLE && half_matches(double_rows[i], 0))
        fail("double error rewritten as good");
    end

    // Repaired rows no longer cancel
    corrected_before = lookup_corrected_seen;
    foreach (single_rows[i]) begin
      send($urandom_range(TP - 1), VC_ESCAPE, logical_header(single_rows[i], 1'($urandom), 1'b0),
           1);
    end
    drain(5000);
    idle(4);
    if (lookup_corrected_seen != corrected_before) fail("repaired rows still corrected on lookup");
  endtask

  // Full lookup load with the clone walk and the scrubber running
  task automatic test_clone(input bit measure);
    int start_cycle;
    int window_start;
    int window_grants[2];
    int target;
    int source;
    bit written[TABLE_ROWS];
    bit issued_during_walk;
    int writes_during_walk;
    load_table(100);
    cfg_value.scrub_interval = 64;
    cfg_value.active_epoch   = 1'b0;
    cfg_value.edge_port      = '0;
    source                   = 0;
    target                   = 1;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      clone_before[row] = model_entry[row][target];
      written[row]      = 0;
    end
    clone_target_loose = 1;
    clone_target_half  = 1'(target);

    // Two adaptive VCs per port keep one flit per cycle moving
    for (int p = 0; p < TP; p++) begin
      for (int i = 0; i < 400 + TABLE_ROWS / 2; i++) begin
        send(p, VC_ADAPTIVE_A + (i % 2), logical_header(random_dest(0), 1'(source), 1'b0), 8);
      end
    end
    ack_delay_max = 0;
    idle(200);
    window_start     = cycle;
    window_grants[0] = grants_per_bank[0];
    window_grants[1] = grants_per_bank[1];
    start_cycle      = cycle;
    access_issue(CMD_CLONE, 0, 0, '0);

    // Writes of the target half during the walk must survive it
    for (int i = 0; i < 20; i++) begin
      int row;
      route_entry_t value;
      idle($urandom_range(200));
      row = $urandom_range(TABLE_ROWS - 1);
      value = random_entry(100);
      clone_before[row] = value;
      issued_during_walk = access.clone_active;
      table_write(row, target, value);
      written[row] = 1;
      if (issued_during_walk && clone_done_seen == 0)
        fail("table write finished during the clone walk");
      if (issued_during_walk) writes_during_walk++;
    end
    while (clone_done_seen == 0 && cycle - start_cycle < 200000) @(negedge clk);
    if (clone_done_seen == 0) fail("clone walk did not finish");
    if (measure) begin
      real rate0;
      real rate1;
      int  span;
      span  = cycle - window_start;
      rate0 = real'(grants_per_bank[0] - window_grants[0]) / span;
      rate1 = real'(grants_per_bank[1] - window_grants[1]) / span;
      $display("FIGURE lookup_rate_bank0 %.3f per cycle", rate0);
      $display("FIGURE lookup_rate_bank1 %.3f per cycle", rate1);
      $display("FIGURE lookup_rate_per_port %.4f per cycle", (rate0 + rate1) / TP);
      $display("FIGURE clone_walk_cycles %0d rows %0d", clone_done_cycle - start_cycle, TABLE_ROWS);
      if ((rate0 + rate1) / TP < 0.9 / 8.0)
        fail($sformatf("lookup rate %.4f per port below one per 8 cycles", (rate0 + rate1) / TP));
    end
    if (access.clone_active) fail("clone still active after done");
    if (writes_during_walk == 0) fail("no write issued during the clone walk");
    clone_target_loose = 0;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      if (!written[row]) model_entry[row][target] = model_entry[row][source];
    end
    drain(100000);
    for (int row = 0; row < TABLE_ROWS; row++) begin
      table_row_t value;
      value = ram_peek(row);
      if (!half_matches(row, 0) || !half_matches(row, 1))
        fail($sformatf("row %0d after clone %h", row, value));
    end
  endtask

  task automatic test_abort();
    load_table(80);
    abort_percent  = 3;
    glitch_percent = 3;
    for (int phase = 0; phase < 4; phase++) begin
      new_costs();
      random_traffic(400, 20, 5, 4);
      drain(20000);
    end
    abort_percent  = 0;
    glitch_percent = 0;
    if (abort_count < 100) fail($sformatf("only %0d aborts", abort_count));
  endtask

  // VC0 heads into a closing link group wait with their timer held, other
  // groups and other VCs are routed, and the held heads go once it opens
  task automatic test_vc0_return();
    load_table(100);
    for (int round = 0; round < 12; round++) begin
      int row;
      int group;
      route_entry_t entry;
      row   = $urandom_range(TABLE_ROWS - 1);
      entry = model_entry[row][0];
      for (int p = 0; p < NUM_PORTS; p++) cfg_value.link_group[p] = PORT_W'($urandom_range(3));
      live  = '1;
      group = int'(cfg_value.link_group[entry.vc0_port]);
      idle(3);
      closing        = '0;
      closing[group] = 1'b1;
      for (int p = 0; p < TP; p++) begin
        send(p, VC_CONTROL, logical_header(row, 1'b0, 1'b0), 2);
        send(p, VC_ESCAPE, logical_header(row, 1'b0, 1'b0), 2);
        send(p, VC_ADAPTIVE_A, logical_header($urandom_range(TABLE_ROWS - 1), 1'b0, 1'b0), 3);
      end
      idle(40 + $urandom_range(200));
      for (int p = 0; p < TP; p++) begin
        if (head_acked[p][VC_CONTROL]) fail($sformatf("port %0d VC0 acked while closing", p));
        if (!t_hold[p][VC_CONTROL]) fail($sformatf("port %0d VC0 timer not held", p));
        if (packets[p][VC_ESCAPE].size() != 0) fail($sformatf("port %0d VC1 waited", p));
      end
      closing = '0;
      drain(2000);
    end

    // Every head above met lookup contention, so one head goes alone for the
    // fastest-route check
    send(0, VC_ESCAPE, logical_header($urandom_range(TABLE_ROWS - 1), 1'b0, 1'b0), 1);
    drain(200);
    if (closed_release_count < 12 * TP)
      fail($sformatf("only %0d VC0 heads released after closing", closed_release_count));
  endtask

  // Ports A and B form one group, and the row sends VC0 to A
  task automatic pick_group(output int row, output int first, output int second);
    do row = $urandom_range(TABLE_ROWS - 1); while (model_entry[row][0].vc0_port == '0);
    first  = int'(model_entry[row][0].vc0_port);
    second = (first + 1 + $urandom_range(NUM_PORTS - 3)) % NUM_PORTS;
    if (second == 0) second = (first == 1) ? 2 : 1;
    for (int p = 0; p < NUM_PORTS; p++) cfg_value.link_group[p] = PORT_W'(p);
    cfg_value.link_group[second] = PORT_W'(first);
  endtask

  // A VC0 head offered before its group closed keeps its port while the group
  // stays closed, a head that meets a closed group with no live port waits
  // instead of being dropped, and path-addressed VC0 heads bound for the
  // group wait like table-addressed ones
  task automatic test_group_hold();
    int row;
    int first;
    int second;
    int other;
    int start;
    load_table(100);
    for (int round = 0; round < 8; round++) begin
      pick_group(row, first, second);
      live    = '1;
      closing = '0;
      idle(3);

      // Offered on the first port, then the group closes as the second port
      // changes. The head stays offered on the first port.
      hold_control_ack = 1;
      send(round % TP, VC_CONTROL, logical_header(row, 1'b0, 1'b0), 2);
      start = cycle;
      while (!r_valid[round % TP][VC_CONTROL] && cycle < start + 50) idle(1);
      idle(2);
      if (int'(r_port[round % TP][VC_CONTROL]) != first)
        fail($sformatf("round %0d: offered on port %0d, expected %0d", round,
                       r_port[round % TP][VC_CONTROL], first));
      closing[first] = 1'b1;
      live[second]   = 1'b0;
      idle(20);
      if (!r_valid[round % TP][VC_CONTROL] || int'(r_port[round % TP][VC_CONTROL]) != first)
        fail($sformatf("round %0d: offered head left port %0d while the group was closed",
                       round, first));

      // The first port dies: the offer is withdrawn and the head waits with
      // its timer held, and it is chosen again when the group opens
      live[first]  = 1'b0;
      live[second] = 1'b1;
      idle(20);
      if (r_valid[round % TP][VC_CONTROL])
        fail($sformatf("round %0d: head still offered to dead port %0d (port %0d)", round, first,
                       r_port[round % TP][VC_CONTROL]));
      if (!t_hold[round % TP][VC_CONTROL])
        fail($sformatf("round %0d: timer of the withdrawn head runs", round));
      closing = '0;
      idle(3);
      if (!r_valid[round % TP][VC_CONTROL] || int'(r_port[round % TP][VC_CONTROL]) != second)
        fail($sformatf("round %0d: head on port %0d after the group opened, expected %0d", round,
                       r_port[round % TP][VC_CONTROL], second));
      hold_control_ack = 0;
      drain(2000);

      // No live port while closed: the head waits, and is dropped once open
      live[second]   = 1'b0;
      closing[first] = 1'b1;
      idle(2);
      send(round % TP, VC_CONTROL, logical_header(row, 1'b0, 1'b0), 2);
      idle(60);
      if (packets[round % TP][VC_CONTROL].size() != 1)
        fail($sformatf("round %0d: head without a live port not held while closed", round));
      else if (!t_hold[round % TP][VC_CONTROL])
        fail($sformatf("round %0d: timer of the held head runs", round));
      closing = '0;
      drain(2000);

      // Path-addressed VC0 into the closed group waits, other traffic goes
      live           = '1;
      closing[first] = 1'b1;
      other          = (second % (NUM_PORTS - 1)) + 1;
      if (other == first) other = (other % (NUM_PORTS - 1)) + 1;
      idle(2);
      for (int p = 0; p < TP; p++) begin
        send(p, VC_CONTROL, path_header(2, (p % 2 == 0) ? first : second), 2);
        send(p, VC_ESCAPE, path_header(2, first), 2);
      end
      send(1, VC_ADAPTIVE_A, path_header(0, 0), 1);
      idle(60);
      for (int p = 0; p < TP; p++) begin
        if (packets[p][VC_CONTROL].size() != 1 || flit_index[p][VC_CONTROL] != 0)
          fail($sformatf("round %0d: port %0d path VC0 head left into the closed group", round, p));
        else if (!t_hold[p][VC_CONTROL])
          fail($sformatf("round %0d: port %0d path VC0 timer runs while held", round, p));
        if (packets[p][VC_ESCAPE].size() != 0)
          fail($sformatf("round %0d: port %0d path VC1 waited", round, p));
      end
      closing = '0;
      drain(2000);

      // Path VC0 to another group and to management passes a closed group,
      // except behind a held head on the same VC
      closing[first] = 1'b1;
      idle(2);
      send(0, VC_CONTROL, path_header(2, (other == first || other == second) ? 0 : other), 2);
      send(1, VC_CONTROL, path_header(0, 0), 2);
      send(2, VC_CONTROL, logical_header(row, 1'b0, 1'b0), 2);
      send(2, VC_CONTROL, path_header(0, 0), 1);
      idle(60);
      if (packets[0][VC_CONTROL].size() != 0) fail($sformatf("round %0d: path VC0 to another port held", round));
      if (packets[1][VC_CONTROL].size() != 0) fail($sformatf("round %0d: path VC0 to management held", round));
      if (packets[2][VC_CONTROL].size() != 2)
        fail($sformatf("round %0d: %0d packets left on port 2 VC0, expected the held head and the path packet behind it",
                       round, packets[2][VC_CONTROL].size()));
      closing = '0;
      drain(2000);
    end
  endtask

  // Voted route and table state flipped under traffic, table commands and
  // scrubbing. Every result must still match the model.
  task automatic test_upset();
    int single_rows[$];
    load_table(90);
    flip_enable = 1'b1;
    for (int phase = 0; phase < 10; phase++) begin
      route_entry_t value;
      int row;
      new_costs();
      cfg_value.active_epoch = phase[0];
      cfg_value.edge_port    = NUM_PORTS'($urandom) & ~NUM_PORTS'(1);
      random_traffic(400, 20, 5, 6);
      drain(20000);
      row   = $urandom_range(TABLE_ROWS - 1);
      value = random_entry(90);
      table_write(row, phase % 2, value);
      model_entry[row][phase%2] = value;
      table_read_check(row, phase % 2);
      table_read_check($urandom_range(TABLE_ROWS - 1), $urandom_range(1));
    end

    // Scrub pass with held rows flipped during their write-back
    for (int i = 0; i < 40; i++) begin
      int row;
      row = i * (TABLE_ROWS / 40);
      inject(row, i % 2, ERROR_SINGLE);
      single_rows.push_back(row);
    end
    held_enable              = 1'b1;
    cfg_value.scrub_interval = 2;
    idle(8 * TABLE_ROWS + 200);
    cfg_value.scrub_interval = 0;
    held_enable              = 1'b0;
    flip_enable              = 1'b0;
    idle(10);
    foreach (single_rows[i]) begin
      model_error[single_rows[i]][0] = ERROR_NONE;
      model_error[single_rows[i]][1] = ERROR_NONE;
    end
    for (int row = 0; row < TABLE_ROWS; row++) begin
      if (!half_matches(row, 0) || !half_matches(row, 1))
        fail($sformatf("row %0d wrong after scrub with upsets", row));
    end

    $display("voted flips %0d, corrections seen %0d, held row flips %0d", flips_voted, upsets_seen,
             flips_held);
    $display("flips per group %p, seen route %0d table %0d", flips_in_group, upsets_route,
             upsets_table);
    if (upsets_seen != flips_voted)
      fail($sformatf("%0d voted flips but %0d corrections reported", flips_voted, upsets_seen));
    if (flips_voted < 200) fail($sformatf("only %0d voted flips", flips_voted));
    if (flips_held == 0) fail("no held row flipped during a write-back");
    if (routed_count < 1000) fail($sformatf("only %0d packets routed", routed_count));
  endtask

  // Core reset in mid-traffic, then heads and a table write right after it
  task automatic test_reset();
    load_table(90);
    for (int round = 0; round < 6; round++) begin
      route_entry_t value;
      int row;
      new_costs();
      random_traffic(200, 20, 5, 4);
      idle(50 + $urandom_range(250));
      rst_n = 1'b0;
      idle(2 + $urandom_range(3));

      // Counts restart, since events in flight are cleared with the design
      stamp_expected = '{default: 0};
      stamp_seen = '{default: 0};
      leave_expected = '{default: 0};
      leave_seen = '{default: 0};
      stamp_vc0_expected = 0;
      stamp_vc0_seen = 0;
      leave_vc0_expected = 0;
      leave_vc0_seen = 0;
      dropped_count = '{default: 0};
      event_drop_count = '{default: 0};
      for (int p = 0; p < TP; p++) begin
        send(p, $urandom_range(NUM_VCS - 1), logical_header(random_dest(0), 1'($urandom), 1'b0), 2);
      end
      row = $urandom_range(TABLE_ROWS - 1);
      value = random_entry(100);
      write_pending = 1'b1;
      write_row = row;
      write_half = 0;
      write_value = value;
      access_req = 1'b1;
      access_cmd = CMD_WRITE;
      access_row = DEST_W'(row);
      access_epoch = 1'b0;
      access_wdata = value;
      rst_n = 1'b1;
      @(negedge clk);
      access_req = 1'b0;
      if (!access.busy) fail("write in the first cycle after reset not taken");
      while (!access.done) @(negedge clk);
      drain(20000);
      table_read_check(row, 0);
    end
  endtask

  task automatic final_checks();
    idle(4);
    if (latency_min <= latency_max) begin
      if (test_name == "table_clone") begin
        $display("FIGURE route_latency_min %0d cycles from front valid to route valid",
                 latency_min);
        $display("FIGURE route_latency_max %0d cycles under full load", latency_max);
      end
      if (latency_min != 3) fail($sformatf("fastest table route took %0d cycles", latency_min));
    end
    $display(
        "routed %0d, dropped %0d/%0d/%0d/%0d (range/invalid/uncorrectable/no port), escaped %0d, non-minimal %0d, cycles %0d",
        routed_count, dropped_count[0], dropped_count[1], dropped_count[2], dropped_count[3],
        escape_count, nonminimal_count, cycle);
    for (int p = 0; p < TP; p++) begin
      if (outstanding[p].size() != 0) fail($sformatf("port %0d lookups without response", p));
    end
    for (int reason = 0; reason < 4; reason++) begin
      if (event_drop_count[reason] != dropped_count[reason])
        fail($sformatf(
             "drop events of reason %0d: %0d, drops %0d",
             reason,
             event_drop_count[reason],
             dropped_count[reason]
             ));
    end
    for (int half = 0; half < HALVES; half++) begin
      if (stamp_seen[half] != stamp_expected[half])
        fail(
            $sformatf(
            "stamp events epoch %0d: %0d expected %0d", half, stamp_seen[half], stamp_expected[half]
            ));
      if (leave_seen[half] != leave_expected[half])
        fail(
            $sformatf(
            "leave events epoch %0d: %0d expected %0d", half, leave_seen[half], leave_expected[half]
            ));
    end
    if (stamp_vc0_seen != stamp_vc0_expected) fail("stamp VC0 events differ");
    if (leave_vc0_seen != leave_vc0_expected) fail("leave VC0 events differ");
  endtask

  initial begin
    test_name = "route_basic";
    seed      = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors                = 0;
    run_checks            = 1'b0;
    ack_delay_max         = 3;
    abort_percent         = 0;
    glitch_percent        = 0;
    latency_min           = 1000000;
    latency_max           = 0;
    hold_adaptive_ack     = 0;
    hold_control_ack      = 0;
    lookup_error_expected = 0;
    clone_target_loose    = 0;
    write_pending         = 0;
    flip_enable           = 1'b0;
    closing               = '0;
    closed_release_count  = 0;
    held_enable           = 1'b0;
    flips_voted           = 0;
    flips_held            = 0;
    upsets_seen           = 0;
    access_req            = 1'b0;
    access_cmd            = CMD_READ;
    access_row            = '0;
    access_epoch          = 1'b0;
    access_wdata          = '0;
    default_config();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    run_checks = 1'b1;
    case (test_name)
      "route_basic":      test_basic();
      "route_drops":      test_drops();
      "route_link_group": test_link_group();
      "route_adaptive":   test_adaptive();
      "route_escape":     test_escape();
      "route_path":       test_path();
      "route_hold":       test_hold();
      "route_abort":      test_abort();
      "route_reset":      test_reset();
      "table_race":       test_race();
      "table_ecc":        test_ecc();
      "table_clone":      test_clone(1'b1);
      "route_upset":      test_upset();
      "route_vc0_return": test_vc0_return();
      "route_group_hold": test_group_hold();
      default:            fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
