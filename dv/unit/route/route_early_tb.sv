// =============================================================================
// route_early_tb.sv
// Early lookup of one route unit, confirmed and cancelled
// =============================================================================

module route_early_tb;

  import hmk_pkg::*;

  localparam int PORT = 1;
  localparam int TP = GROUP_SIZE;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RESULT_LIMIT = 12;

  localparam logic [1:0] CMD_WRITE = 2'd1;

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------

  logic  clk;
  logic  rst_n;
  int    cycle;
  int    errors;
  string test_name;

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
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Route unit of one port and the table of its group
  // ---------------------------------------------------------------------------

  cfg_t                                cfg_value;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] order;
  logic [NUM_PORTS-1:0][   COST_W-1:0] cost;

  hmk_cfg_if cfg_bus ();
  hmk_front_if front ();
  hmk_flit_if arrival ();
  hmk_lookup_if lookup[TP] ();
  hmk_route_if route ();
  hmk_timeout_if timeout ();
  hmk_table_access_if access ();

  assign cfg_bus.cfg             = cfg_value;
  assign cfg_bus.port_live       = '1;
  assign cfg_bus.vc0_closing     = '0;
  assign cfg_bus.vc0_inflow_hold = '0;
  assign cfg_bus.port_dead       = '0;
  assign order                   = '1;
  assign cost                    = '0;

  logic          [NUM_VCS-1:0] f_valid;
  flit_word_t    [NUM_VCS-1:0] f_word;
  logic          [NUM_VCS-1:0] f_empty;
  logic          [NUM_VCS-1:0] f_abort;
  logic                        f_pop;
  logic          [   VC_W-1:0] f_pop_vc;
  logic                        a_unchecked;
  logic          [   VC_W-1:0] a_vc;
  flit_t                       a_flit;
  route_events_t               events;
  logic                        upset;

  assign front.valid      = f_valid;
  assign front.next_valid = '0;
  assign front.word       = f_word;
  assign front.index      = '0;
  assign front.empty      = f_empty;
  assign front.abort      = f_abort;
  assign front.pop        = f_pop;
  assign front.pop_vc     = f_pop_vc;
  assign front.granted    = '0;
  assign arrival.unchecked = a_unchecked;
  assign arrival.valid    = a_unchecked;
  assign arrival.vc       = a_vc;
  assign arrival.flit     = a_flit;
  assign route.ack        = '0;
  assign timeout.busy     = '0;
  assign timeout.forward  = '0;
  assign timeout.truncate = '0;

  hmk_route #(
      .PORT        (PORT),
      .EARLY_LOOKUP(1'b1)
  ) u_route (
      .clk            (clk),
      .rst_n          (rst_n),
      .front          (front),
      .arrival        (arrival),
      .lookup         (lookup[PORT]),
      .route          (route),
      .timeout        (timeout),
      .cfg            (cfg_bus),
      .order          (order),
      .cost           (cost),
      .events         (events),
      .upset_corrected(upset)
  );

  // The other ports of the group ask nothing
  for (genvar p = 0; p < TP; p++) begin : g_quiet
    if (p != PORT) begin : g_tie
      assign lookup[p].req   = 1'b0;
      assign lookup[p].dest  = '0;
      assign lookup[p].epoch = 1'b0;
      assign lookup[p].vc    = '0;
    end
  end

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

  // Lookup grants of the port, and every route event, counted per cycle
  logic l_req;
  logic l_gnt;
  logic [DEST_W-1:0] l_dest;
  logic [VC_W-1:0] l_vc;

  assign l_req  = lookup[PORT].req;
  assign l_gnt  = lookup[PORT].gnt;
  assign l_dest = lookup[PORT].dest;
  assign l_vc   = lookup[PORT].vc;

  int grants;
  int event_pulses;
  int stamps;

  always @(posedge clk) begin
    if (rst_n) begin
      if (l_req && l_gnt) grants++;
      if (events != '0) event_pulses++;
      if (events.stamp) stamps++;
      if (upset || table_upset) fail("repair reported without an upset");
    end
  end

  // ---------------------------------------------------------------------------
  // Table image
  // ---------------------------------------------------------------------------

  route_entry_t model_entry[int];

  task automatic table_write(input int row, input route_entry_t value);
    @(negedge clk);
    while (access.busy) @(negedge clk);
    access_req   = 1'b1;
    access_cmd   = CMD_WRITE;
    access_row   = DEST_W'(row);
    access_epoch = 1'b0;
    access_wdata = value;
    @(negedge clk);
    access_req = 1'b0;
    while (!access.done) @(negedge clk);
    model_entry[row] = value;
  endtask

  // One live choice per class, so the expected port follows from the row
  function automatic route_entry_t row_value(input int row);
    route_entry_t entry;
    entry             = '0;
    entry.valid       = 1'b1;
    entry.vc0_port    = PORT_W'((row + 2) % NUM_PORTS);
    entry.escape_port = PORT_W'((row + 3) % NUM_PORTS);
    entry.minimal     = NUM_PORTS'(1) << ((row % 2 == 0) ? 4 : 6);
    return entry;
  endfunction

  function automatic int expected_port(input int row, input int v);
    route_entry_t entry;
    entry = model_entry[row];
    if (v == VC_CONTROL) return int'(entry.vc0_port);
    if (v == VC_ESCAPE) return int'(entry.escape_port);
    for (int p = 0; p < NUM_PORTS; p++) if (entry.minimal[p]) return p;
    return -1;
  endfunction

  function automatic logic [NUM_VCS-1:0] expected_mask(input int v);
    if (v == VC_CONTROL) return NUM_VCS'(1) << VC_CONTROL;
    if (v == VC_ESCAPE) return NUM_VCS'(1) << VC_ESCAPE;
    return (NUM_VCS'(1) << VC_ADAPTIVE_A) | (NUM_VCS'(1) << VC_ADAPTIVE_B);
  endfunction

  function automatic flit_t head_flit(input int dest);
    head_logical_t head;
    flit_t flit;
    head      = '0;
    head.dest = DEST_W'(dest);
    head.user = 16'($urandom);
    head.payload = $urandom;
    flit.data = FLIT_W'(head);
    flit.kind = KIND_SINGLE;
    return flit;
  endfunction

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------

  task automatic clear_inputs();
    f_valid     = '0;
    f_word      = '0;
    f_empty     = '1;
    f_abort     = '0;
    f_pop       = 1'b0;
    f_pop_vc    = '0;
    a_unchecked = 1'b0;
    a_vc        = '0;
    a_flit      = '0;
  endtask

  // Waits for the route result of the head at the front of VC v, checks it
  // against the row and pops the head. Returns the cycles from the arrival.
  task automatic take_result(input int v, input int row, input int start, output int latency);
    int waited;
    waited  = 0;
    latency = -1;
    while (!route.valid[v]) begin
      @(negedge clk);
      if (++waited > RESULT_LIMIT) begin
        fail($sformatf("VC %0d: no route result for row %0d", v, row));
        return;
      end
    end
    latency = cycle - start;
    if (int'(route.port[v]) != expected_port(row, v))
      fail($sformatf("VC %0d row %0d: port %0d, expected %0d", v, row, route.port[v],
                     expected_port(row, v)));
    if (route.vc_mask[v] != expected_mask(v))
      fail($sformatf("VC %0d row %0d: VC mask %b, expected %b", v, row, route.vc_mask[v],
                     expected_mask(v)));
    if (route.rewrite[v].stamp != cfg_value.edge_port[PORT])
      fail($sformatf("VC %0d row %0d: stamp %b on a port with edge %b", v, row,
                     route.rewrite[v].stamp, cfg_value.edge_port[PORT]));
    if (route.rewrite[v].stamp && route.rewrite[v].epoch != cfg_value.active_epoch)
      fail($sformatf("VC %0d row %0d: head not stamped with the active epoch", v, row));
    f_pop    = 1'b1;
    f_pop_vc = VC_W'(v);
    @(negedge clk);
    f_pop      = 1'b0;
    f_valid[v] = 1'b0;
    f_empty[v] = 1'b1;
    repeat (2) @(negedge clk);
    if (route.valid[v]) fail($sformatf("VC %0d: route result kept after the pop", v));
  endtask

  // A head arrives at an empty VC. With early set it is marked unchecked in
  // the receive register and looked up from there, else it is looked up from
  // staging. It reaches the front in the next cycle either way.
  task automatic arrive_confirmed(input int v, input int row, input bit early, output int latency);
    flit_t head;
    int grants_before;
    int start;
    head   = head_flit(row);
    grants_before = grants;
    @(negedge clk);
    start       = cycle;
    a_unchecked = early;
    a_vc        = VC_W'(v);
    a_flit      = head;
    #1;
    if (early && !(l_req && l_gnt && int'(l_vc) == v && int'(l_dest) == row))
      fail($sformatf("VC %0d row %0d: no lookup granted from the receive register", v, row));
    if (!early && l_req) fail($sformatf("VC %0d: lookup asked for a head still unchecked", v));
    @(negedge clk);
    a_unchecked     = 1'b0;
    f_valid[v]      = 1'b1;
    f_word[v]       = '0;
    f_word[v].flit  = head;
    f_empty[v]      = 1'b0;
    take_result(v, row, start, latency);
    if (grants - grants_before != 1)
      fail($sformatf("VC %0d row %0d: %0d lookups granted for one head", v, row, grants - grants_before));
  endtask

  typedef enum int {
    CANCEL_CRC,
    CANCEL_FLUSH,
    CANCEL_BODY
  } cancel_e;

  // The early lookup of a head is cancelled in the next cycle: the word
  // failed its CRC and never lands, a flush aborts it, or the front shows a
  // word that is not a head. Nothing is counted and no result is given. A
  // later head of the same VC, looked up from staging after a gap of some
  // cycles, gets the result of its own row.
  task automatic arrive_cancelled(input int v, input int bad_row, input int good_row,
                                  input cancel_e cause, input int gap);
    flit_t head;
    int before_grants;
    int before_events;
    int latency;
    head          = head_flit(bad_row);
    before_grants = grants;
    before_events = event_pulses;
    @(negedge clk);
    a_unchecked = 1'b1;
    a_vc        = VC_W'(v);
    a_flit      = head;
    #1;
    if (!(l_req && l_gnt && int'(l_vc) == v && int'(l_dest) == bad_row))
      fail($sformatf("VC %0d row %0d: no lookup granted from the receive register", v, bad_row));
    @(negedge clk);
    a_unchecked = 1'b0;
    case (cause)
      CANCEL_CRC: begin
        f_valid[v] = 1'b0;
      end
      CANCEL_FLUSH: begin
        f_valid[v]     = 1'b1;
        f_word[v].flit = head;
        f_empty[v]     = 1'b0;
        f_abort[v]     = 1'b1;
      end
      CANCEL_BODY: begin
        f_valid[v]          = 1'b1;
        f_word[v].flit      = head;
        f_word[v].flit.kind = KIND_BODY;
        f_empty[v]          = 1'b0;
      end
    endcase
    @(negedge clk);
    f_abort[v] = 1'b0;
    if (cause != CANCEL_CRC) begin
      // The buffer drops the word, and the VC is empty again
      f_valid[v] = 1'b0;
      f_empty[v] = 1'b1;
    end

    // The cancelled lookup answers in this time, and nothing may follow
    for (int c = 0; c < gap; c++) begin
      if (route.valid[v]) fail($sformatf("VC %0d: route result for a cancelled lookup", v));
      if (front.discard) fail($sformatf("VC %0d: cancelled head discarded as a drop", v));
      @(negedge clk);
    end
    if (grants - before_grants != 1)
      fail($sformatf("VC %0d: %0d lookups granted for one cancelled head", v,
                     grants - before_grants));

    // The next head lands at the front from staging
    begin
      flit_t good;
      int start;
      good           = head_flit(good_row);
      start          = cycle;
      f_valid[v]     = 1'b1;
      f_word[v].flit = good;
      f_empty[v]     = 1'b0;
      @(negedge clk);
      take_result(v, good_row, start, latency);
    end
    if (grants - before_grants != 2)
      fail($sformatf("VC %0d: %0d lookups granted for a cancelled and a later head", v,
                     grants - before_grants));
    if (event_pulses - before_events != int'(cfg_value.edge_port[PORT]))
      fail($sformatf("VC %0d: %0d event pulses, expected %0d for the later head", v,
                     event_pulses - before_events, cfg_value.edge_port[PORT]));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  localparam int INVALID_ROW = 40;
  localparam int FAR_ROW = TABLE_ROWS + 17;

  initial begin
    int seed;
    int early_latency[NUM_VCS];
    int staged_latency[NUM_VCS];
    int confirmed;
    int cancelled;
    int stamped_heads;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "route_early";
    void'($urandom(seed));
    errors       = 0;
    cycle        = 0;
    grants       = 0;
    event_pulses = 0;
    stamps       = 0;
    confirmed    = 0;
    cancelled    = 0;
    cfg_value                 = '0;
    cfg_value.port_enable     = '1;
    cfg_value.edge_port       = NUM_PORTS'(1) << PORT;
    cfg_value.escape_wait     = DEFAULT_ESCAPE_WAIT;
    cfg_value.cost_shift      = DEFAULT_COST_SHIFT;
    cfg_value.nonminimal_bias = DEFAULT_NONMINIMAL_BIAS;
    cfg_value.maint_wait      = DEFAULT_MAINT_WAIT;
    for (int p = 0; p < NUM_PORTS; p++) cfg_value.link_group[p] = PORT_W'(p);
    access_req   = 1'b0;
    access_cmd   = '0;
    access_row   = '0;
    access_epoch = 1'b0;
    access_wdata = '0;
    clear_inputs();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int row = 0; row < 16; row++) table_write(row, row_value(row));
    table_write(INVALID_ROW, '0);
    repeat (8) @(negedge clk);

    // The port stamps in the first pass and not in the second, where a
    // packet removed after its lookup counts as having left
    for (int pass = 0; pass < 2; pass++) begin
      cfg_value.edge_port = (pass == 0) ? NUM_PORTS'(1) << PORT : '0;
      repeat (4) @(negedge clk);

      // Confirmed lookups take one cycle less than lookups from staging
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int i = 0; i < 4; i++) begin
          int row;
          row = $urandom_range(15);
          arrive_confirmed(v, row, 1, early_latency[v]);
          arrive_confirmed(v, row, 0, staged_latency[v]);
          confirmed++;
          if (staged_latency[v] - early_latency[v] != 1)
            fail($sformatf("VC %0d: result %0d cycles after arrival with the early lookup, %0d without",
                           v, early_latency[v], staged_latency[v]));
        end
      end

      // Cancelled lookups of rows that would be dropped and counted, with
      // the next head right behind and later
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int cause = CANCEL_CRC; cause <= CANCEL_BODY; cause++) begin
          for (int gap = 0; gap <= 4; gap += 2) begin
            arrive_cancelled(v, (gap == 2) ? FAR_ROW : INVALID_ROW, $urandom_range(15),
                             cancel_e'(cause), gap);
            cancelled++;
          end
        end
      end
      if (pass == 0) stamped_heads = stamps;
    end

    repeat (8) @(negedge clk);
    $display(
        "FIGURE route_early: %0d confirmed lookups, result %0d cycles after arrival against %0d from staging, %0d cancelled lookups, %0d lookups granted, %0d stamps",
        confirmed, early_latency[0], staged_latency[0], cancelled, grants, stamps);
    if (stamped_heads != confirmed + cancelled / 2 || stamps != stamped_heads)
      fail($sformatf("%0d stamps, %0d on the edge pass, for %0d heads that left there", stamps,
                     stamped_heads, confirmed + cancelled / 2));
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
