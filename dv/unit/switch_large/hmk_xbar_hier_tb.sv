// =============================================================================
// hmk_xbar_hier_tb.sv
// Smoke tests of the hierarchical crossbar
// =============================================================================

module hmk_xbar_hier_tb;
  import hmk_pkg::*;

  localparam int unsigned NP = NUM_PORTS;
  localparam int unsigned COLUMNS = NUM_PORTS / GROUP_SIZE;
  localparam int unsigned ROWS = NUM_PORTS / GROUP_SIZE;
  localparam int unsigned GRID_ROW_W = $clog2(ROWS);
  localparam int unsigned LANES = 2;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned PIPE_LATENCY = 3;

  typedef struct {
    bit active;
    int output_port;
    int vc;
    int length;
    int sent;
    int id;
    int start_cycle;
  } stream_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                             clk;
  logic                                             rst_n;
  logic       [NP-1:0]                              launch_valid;
  xbar_word_t [NP-1:0]                              launch_word;
  logic       [NP-1:0][   VC_W-1:0]                 launch_in_vc;
  logic       [NP-1:0][ PORT_W-1:0]                 launch_port;
  logic       [NP-1:0][   VC_W-1:0]                 launch_out_vc;
  logic       [NP-1:0]                              launch_start;
  logic       [NP-1:0]                              launch_end;
  logic       [NP-1:0]                              launch_error;
  logic       [NP-1:0][COLUMNS-1:0][   NUM_VCS-1:0] slot_free;
  logic       [NP-1:0][NUM_VCS-1:0]                 available;
  logic       [NP-1:0]                              dead;
  logic       [NP-1:0][  LANES-1:0]                 room;
  logic       [NP-1:0]                              spend;
  logic       [NP-1:0][   VC_W-1:0]                 spend_vc;
  logic       [NP-1:0][NUM_VCS-1:0]                 vc_busy;
  logic       [NP-1:0][NUM_VCS-1:0][GRID_ROW_W-1:0] vc_owner_row;
  logic       [NP-1:0]                              out_valid;
  xbar_word_t [NP-1:0]                              out_word;
  logic       [NP-1:0]                              release_valid;
  logic       [NP-1:0][   VC_W-1:0]                 release_vc;

  hmk_xbar_hier u_dut (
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
      .vc_busy      (vc_busy),
      .vc_owner_row (vc_owner_row),
      .out_valid    (out_valid),
      .out_word     (out_word),
      .release_valid(release_valid),
      .release_vc   (release_vc)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  string      test_name;
  int         seed;
  int         cycle;
  int         errors;
  int         packets_target;
  int         packets_started;
  int         packets_done;
  int         room_percent;
  int         only_input;
  int         only_output;
  int         max_length;
  int         only_vc;
  int         min_length;
  stream_t    stream          [NP][NUM_VCS];
  int         slots           [NP][COLUMNS] [NUM_VCS];
  bit         owner_busy      [NP][NUM_VCS];
  int         owner_input     [NP][NUM_VCS];
  int         idle_since      [NP][NUM_VCS];
  int         spends          [NP][NUM_VCS];
  int         delivered       [NP][NUM_VCS];
  xbar_word_t expected        [NP][NUM_VCS] [      $];
  int         launch_cycle    [NP][NUM_VCS] [      $];
  int         rate_first;
  int         rate_last;
  int         rate_flits;
  int         control_worst;
  int         next_id;
  bit         running = 1'b0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic xbar_word_t make_word(input int output_port, input int vc, input int index,
                                           input kind_e kind, input int id);
    xbar_word_t word;
    word                = '0;
    word.flit.vc        = VC_W'(vc);
    word.flit.port      = PORT_W'(output_port);
    word.flit.index     = INDEX_W'(index);
    word.flit.flit.kind = kind;
    word.flit.flit.data = {32'(id), 32'($urandom)};
    word.check          = XBAR_CHECK_W'($urandom);
    return word;
  endfunction

  // Packets of one input take turns flit by flit across its streams
  task automatic drive_inputs();
    launch_valid = '0;
    for (int p = 0; p < NP; p++) begin
      int order [NUM_VCS];
      int first;
      first = $urandom_range(NUM_VCS - 1);
      for (int k = 0; k < NUM_VCS; k++) order[k] = (first + k) % NUM_VCS;
      foreach (order[k]) begin
        automatic int v = order[k];
        automatic int column;
        kind_e kind;
        if (!stream[p][v].active || launch_valid[p]) continue;
        column = stream[p][v].output_port / GROUP_SIZE;
        if (slots[p][column][v] == 0) continue;
        if (stream[p][v].start_cycle > cycle) continue;
        if (stream[p][v].length == 1) kind = KIND_SINGLE;
        else if (stream[p][v].sent == 0) kind = KIND_HEAD;
        else if (stream[p][v].sent == stream[p][v].length - 1) kind = KIND_TAIL;
        else kind = KIND_BODY;
        launch_valid[p] = 1'b1;
        launch_in_vc[p] = VC_W'(v);
        launch_port[p] = PORT_W'(stream[p][v].output_port);
        launch_out_vc[p] = VC_W'(v);
        launch_start[p] = (kind == KIND_HEAD) || (kind == KIND_SINGLE);
        launch_end[p] = (kind == KIND_TAIL) || (kind == KIND_SINGLE);
        launch_error[p] = 1'b0;
        launch_word[p] =
            make_word(stream[p][v].output_port, v, stream[p][v].sent, kind, stream[p][v].id);
        expected[stream[p][v].output_port][v].push_back(launch_word[p]);
        launch_cycle[stream[p][v].output_port][v].push_back(cycle);
        slots[p][column][v]--;
        stream[p][v].sent++;
        if (stream[p][v].sent == stream[p][v].length) stream[p][v].active = 0;
      end
    end
  endtask

  // An output VC goes to a new packet only after a cycle idle, as hmk_vcalloc
  // does, and the first flit follows one cycle after the grant
  task automatic start_packets();
    for (int p = 0; p < NP; p++) begin
      if (only_input >= 0 && p != only_input) continue;
      for (int v = 0; v < NUM_VCS; v++) begin
        int o;
        if (only_vc >= 0 && v != only_vc) continue;
        if (stream[p][v].active || packets_started >= packets_target) continue;
        o = (only_output >= 0) ? only_output : $urandom_range(NP - 1);
        if (owner_busy[o][v] || idle_since[o][v] >= cycle) continue;
        owner_busy[o][v] = 1;
        owner_input[o][v] = p;
        stream[p][v] = '{1, o, v, $urandom_range(min_length, max_length), 0, next_id, cycle + 1};
        next_id++;
        packets_started++;
      end
    end
  endtask

  always_comb begin
    for (int o = 0; o < NP; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        vc_busy[o][v]      = owner_busy[o][v];
        vc_owner_row[o][v] = GRID_ROW_W'(owner_input[o][v] / GROUP_SIZE);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    for (int o = 0; o < NP; o++) begin
      if (spend[o]) begin
        if (!available[o][spend_vc[o]]) fail($sformatf("spend without available at port %0d", o));
        spends[o][spend_vc[o]]++;
      end
      if (out_valid[o]) begin
        int v;
        xbar_word_t want;
        v = int'(out_word[o].flit.vc);
        if (expected[o][v].size() == 0) begin
          fail($sformatf("unexpected flit at port %0d VC %0d", o, v));
        end else begin
          want = expected[o][v].pop_front();
          if (out_word[o] !== want) fail($sformatf("wrong flit at port %0d VC %0d", o, v));
          delivered[o][v]++;
          if (delivered[o][v] > spends[o][v]) fail($sformatf("flit without credit at %0d", o));
          if (v == VC_CONTROL && want.flit.flit.kind inside {KIND_HEAD, KIND_SINGLE}) begin
            int latency = cycle - launch_cycle[o][v][0] - 1;
            if (latency > control_worst) control_worst = latency;
          end
          void'(launch_cycle[o][v].pop_front());
          if (o == only_output) begin
            if (want.flit.flit.kind == KIND_HEAD) rate_first = cycle;
            if (want.flit.flit.kind == KIND_TAIL) begin
              rate_flits += int'(want.flit.index);
              rate_last += cycle - rate_first;
            end
          end
        end
      end
      if (release_valid[o]) begin
        int v = int'(release_vc[o]);
        if (!owner_busy[o][v]) fail($sformatf("release of a free VC at port %0d", o));
        if (expected[o][v].size() != 1) fail($sformatf("early release at port %0d VC %0d", o, v));
        owner_busy[o][v] = 0;
        idle_since[o][v] = cycle + 1;
        packets_done++;
      end
    end
    for (int p = 0; p < NP; p++) begin
      for (int c = 0; c < COLUMNS; c++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (slot_free[p][c][v]) slots[p][c][v]++;
          if (slots[p][c][v] > SLOTS) fail($sformatf("slot returned twice, input %0d", p));
        end
      end
    end
  endtask

  // Combinational outputs are sampled at the edge, after the stimulus of the
  // cycle has settled
  always @(posedge clk) begin
    if (running) check_outputs();
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "xbar_hier_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    packets_target = 2000;
    room_percent   = 100;
    only_input     = -1;
    only_output    = -1;
    max_length     = 8;
    only_vc        = -1;
    min_length     = 1;
    case (test_name)
      "xbar_hier_random": room_percent = 70;
      "xbar_hier_rate": begin
        only_input     = 5;
        only_output    = 21;
        only_vc        = VC_ADAPTIVE_A;
        min_length     = 32;
        max_length     = 32;
        packets_target = 40;
      end
      "xbar_hier_control": begin
        max_length     = 8;
        packets_target = 3000;
      end
      default: begin
        $display("TEST FAILED %s unknown test", test_name);
        $finish;
      end
    endcase

    errors = 0;
    cycle = 0;
    next_id = 1;
    control_worst = 0;
    rate_flits = 0;
    rate_last = 0;
    foreach (slots[p, c, v]) slots[p][c][v] = SLOTS;
    foreach (owner_busy[o, v]) begin
      owner_busy[o][v] = 0;
      owner_input[o][v] = 0;
      idle_since[o][v] = 0;
      spends[o][v] = 0;
      delivered[o][v] = 0;
    end
    foreach (stream[p, v]) stream[p][v].active = 0;
    launch_valid = '0;
    launch_word = '0;
    launch_in_vc = '0;
    launch_port = '0;
    launch_out_vc = '0;
    launch_start = '0;
    launch_end = '0;
    launch_error = '0;
    available = '1;
    dead = '0;
    room = '1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    running = 1'b1;
    while (cycle < WATCHDOG) begin
      @(negedge clk);
      for (int o = 0; o < NP; o++) begin
        for (int k = 0; k < LANES; k++) room[o][k] = ($urandom_range(99) < room_percent);
      end
      start_packets();
      drive_inputs();
      cycle++;
      if (packets_done == packets_target) break;
    end

    // The last tail reaches the column register a cycle after its release
    repeat (4) @(negedge clk);
    running = 1'b0;

    // Drain check
    foreach (expected[o, v]) begin
      if (expected[o][v].size() != 0) fail($sformatf("flits left for port %0d VC %0d", o, v));
    end
    if (cycle >= WATCHDOG) fail("watchdog expired");
    if (test_name == "xbar_hier_rate") begin
      real rate;
      rate = real'(rate_flits) / real'(rate_last);
      $display(
          "FIGURE single VC stream through one subswitch, within packets: %0.3f flit per cycle",
          rate);
      if (rate < 0.99) fail("single VC stream below one flit per cycle");
    end
    if (test_name != "xbar_hier_rate") begin
      $display("FIGURE worst VC0 head launch to column register: %0d cycles", control_worst);
      if (room_percent == 100 && control_worst > PIPE_LATENCY) fail("VC0 head delayed");
    end
    $display("packets %0d, cycles %0d", packets_done, cycle);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s %0d errors", test_name, errors);
    $finish;
  end

endmodule
