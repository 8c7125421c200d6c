// =============================================================================
// tb_rst_sync.sv
// Voted reset synchronizer under upsets and real resets
// =============================================================================

module tb_rst_sync;

  localparam int unsigned COPIES = 3;
  localparam int unsigned STAGES = 3;
  localparam int unsigned ENTRY_EDGES = 3;
  localparam int unsigned EXIT_EDGES = 2;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned CORE_MIN = hmk_pkg::CORE_RESET_CYCLES;
  localparam int unsigned LEAVES = 3;

  logic        clk;
  logic        rst_in_n;
  logic        rst_n;
  logic        core_rst_n;
  logic [15:0] count_q;
  logic [15:0] count_model;
  logic [15:0] core_count_q;

  string       test_name = "prim_rst_sync";
  string       first_error = "";
  int          errors = 0;
  int          seed = 1;
  int          cycle = 0;
  int          resets_seen = 0;

  // ---------------------------------------------------------------------------
  // Device under test and a load that any reset would clear
  // ---------------------------------------------------------------------------

  hmk_rst_sync_voted u_dut (
      .clk       (clk),
      .rst_in_n  (rst_in_n),
      .copy_rst_n(),
      .rst_n     (rst_n)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  // The core reset instance, with its minimum length
  logic [COPIES-1:0] core_copy_rst_n;

  hmk_rst_sync_voted #(
      .MIN_CYCLES(CORE_MIN)
  ) u_core (
      .clk       (clk),
      .rst_in_n  (rst_in_n),
      .copy_rst_n(core_copy_rst_n),
      .rst_n     (core_rst_n)
  );

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      core_count_q <= '0;
    end else begin
      core_count_q <= core_count_q + 1'b1;
    end
  end

  // Registered leaves of the core reset, each one cycle behind it. The
  // bench may hold any copy low or high on its way to the leaves.
  logic [COPIES-1:0] held_low;
  logic [COPIES-1:0] held_high;
  logic [COPIES-1:0] tree_rst_n;
  logic [LEAVES-1:0] leaf_rst_n;
  logic              leaf_model_n;
  bit                leaf_model_on;
  logic [15:0]       leaf_count_q;

  assign tree_rst_n = (core_copy_rst_n & ~held_low) | held_high;

  hmk_rst_tree #(
      .LEAVES(LEAVES)
  ) u_tree (
      .clk     (clk),
      .rst_in_n(tree_rst_n),
      .rst_n   (leaf_rst_n)
  );

  always @(posedge clk) begin
    leaf_model_n <= core_rst_n;
    if (leaf_model_on && cycle > 2 && leaf_rst_n !== {LEAVES{leaf_model_n}})
      check(1'b0, $sformatf("core reset leaves %b, expected the core reset of the cycle before, %b",
                            leaf_rst_n, leaf_model_n));
  end

  always_ff @(posedge clk) begin
    if (!leaf_rst_n[0]) begin
      leaf_count_q <= '0;
    end else begin
      leaf_count_q <= leaf_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Clock, watchdog, report
  // ---------------------------------------------------------------------------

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

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (first_error == "") first_error = what;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Upsets
  // ---------------------------------------------------------------------------

  // Stages 0 and 1 are the synchronizer flops of a copy, stage 2 its filter
  task automatic flip(input int copy, input int stage);
    case (copy)
      0: begin
        if (stage < 2) u_dut.g_copy[0].u_sync.stage_q[stage] = ~u_dut.g_copy[0].u_sync.stage_q[stage];
        else u_dut.g_copy[0].filter_q = ~u_dut.g_copy[0].filter_q;
      end
      1: begin
        if (stage < 2) u_dut.g_copy[1].u_sync.stage_q[stage] = ~u_dut.g_copy[1].u_sync.stage_q[stage];
        else u_dut.g_copy[1].filter_q = ~u_dut.g_copy[1].filter_q;
      end
      default: begin
        if (stage < 2) u_dut.g_copy[2].u_sync.stage_q[stage] = ~u_dut.g_copy[2].u_sync.stage_q[stage];
        else u_dut.g_copy[2].filter_q = ~u_dut.g_copy[2].filter_q;
      end
    endcase
  endtask

  // rst_n is sampled just before each rising edge, and the load is checked
  // against a count that no reset has touched
  task automatic run_clean(input int cycles, input string what);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      count_model = count_model + 1'b1;
      check(rst_n === 1'b1, $sformatf("%s: reset asserted", what));
      check(count_q === count_model, $sformatf("%s: load count %0d, expected %0d", what, count_q,
                                               count_model));
    end
  endtask

  task automatic hold_reset(input int cycles, input string what);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      check(rst_n === 1'b0, $sformatf("%s: reset released", what));
    end
  endtask

  // The pin changes at a random point of the cycle, as an asynchronous pin
  // may. The first rising edge after the change is edge 1.
  task automatic set_pin(input logic value);
    @(negedge clk);
    #($urandom_range(1, 4));
    rst_in_n = value;
  endtask

  task automatic real_reset(input int low_cycles, input string what);
    set_pin(1'b0);
    for (int edge_number = 1; edge_number <= ENTRY_EDGES + low_cycles; edge_number++) begin
      @(posedge clk);
      #1;
      if (edge_number < ENTRY_EDGES) begin
        count_model = count_model + 1'b1;
        check(rst_n === 1'b1, $sformatf("%s: reset after %0d edges", what, edge_number));
      end else begin
        check(rst_n === 1'b0, $sformatf("%s: no reset after %0d edges", what, edge_number));
      end
    end
    set_pin(1'b1);
    for (int edge_number = 1; edge_number <= EXIT_EDGES; edge_number++) begin
      @(posedge clk);
      #1;
      if (edge_number < EXIT_EDGES)
        check(rst_n === 1'b0, $sformatf("%s: released after %0d edges", what, edge_number));
      else check(rst_n === 1'b1, $sformatf("%s: not released after %0d edges", what, edge_number));
    end
    count_model = 16'd0;
    check(count_q === 16'd0, $sformatf("%s: load not cleared", what));
    resets_seen++;
  endtask

  // ---------------------------------------------------------------------------
  // Minimum length of the core reset
  // ---------------------------------------------------------------------------

  // One bit of the length counter of one copy
  task automatic flip_counter(input int copy, input int bit_index);
    case (copy)
      0: u_core.g_stretch.g_hold[0].u_hold.count_q[bit_index] =
          ~u_core.g_stretch.g_hold[0].u_hold.count_q[bit_index];
      1: u_core.g_stretch.g_hold[1].u_hold.count_q[bit_index] =
          ~u_core.g_stretch.g_hold[1].u_hold.count_q[bit_index];
      default: u_core.g_stretch.g_hold[2].u_hold.count_q[bit_index] =
          ~u_core.g_stretch.g_hold[2].u_hold.count_q[bit_index];
    endcase
  endtask

  // A pin low at exactly low_edges rising edges. The reset is asserted from
  // edge 3 for the longer of low_edges - 1 and CORE_MIN cycles. A flip of a
  // counter or synchronizer copy may be made at flip_edge.
  task automatic core_pulse(input int low_edges, input int flip_edge, input string what);
    int length;
    int last_edge;
    int low_seen;
    length    = (low_edges - 1 > int'(CORE_MIN)) ? low_edges - 1 : int'(CORE_MIN);
    last_edge = (low_edges == 1) ? low_edges + 4 : 2 + length + 3;
    low_seen  = 0;
    set_pin(1'b0);
    for (int edge_number = 1; edge_number <= last_edge; edge_number++) begin
      @(posedge clk);
      #1;
      if (edge_number == low_edges) begin
        fork
          set_pin(1'b1);
        join_none
      end
      if (edge_number == flip_edge) begin
        @(negedge clk);
        if (edge_number % 2 == 0) flip_counter(edge_number % 3, $urandom % CORE_MIN);
        else flip_core_sync(edge_number % 3, edge_number % 3);
      end
      if (core_rst_n !== 1'b1) low_seen++;
      if (low_edges == 1 || edge_number < 3 || edge_number > 2 + length) begin
        check(core_rst_n === 1'b1, $sformatf("%s: core reset at edge %0d", what, edge_number));
      end else begin
        check(core_rst_n === 1'b0, $sformatf("%s: no core reset at edge %0d", what,
                                             edge_number));
      end
    end
    if (low_edges > 1) begin
      check(low_seen == length, $sformatf("%s: core reset for %0d cycles, expected %0d", what,
                                          low_seen, length));
      check(core_count_q == 16'(last_edge - 3 - length), $sformatf(
            "%s: core load not cleared", what));
      resets_seen++;
    end
  endtask

  // Copy 2 misses the first low sample of a two-edge pulse, so only copies 0
  // and 1 see the pin low at two edges. Fifty edges later the counter of
  // copy 0 is set full and copy 0 of leaf 1 is released. The reset must
  // still last exactly CORE_MIN cycles, and the leaves follow it.
  task automatic core_split_pulse(input string what);
    int last_edge;
    int low_seen;
    last_edge = 2 + int'(CORE_MIN) + 3;
    low_seen  = 0;
    set_pin(1'b0);
    for (int edge_number = 1; edge_number <= last_edge; edge_number++) begin
      @(posedge clk);
      #1;
      if (edge_number == 1) u_core.g_copy[2].u_sync.stage_q[0] = 1'b1;
      if (edge_number == 2) begin
        fork
          set_pin(1'b1);
        join_none
      end
      if (edge_number == 50) begin
        @(negedge clk);
        u_core.g_stretch.g_hold[0].u_hold.count_q[CORE_MIN-1] = 1'b1;
        u_tree.g_leaf[1].u_leaf.copy_q[0] = 1'b1;
      end
      if (core_rst_n !== 1'b1) low_seen++;
      if (edge_number < 3 || edge_number > 2 + int'(CORE_MIN)) begin
        check(core_rst_n === 1'b1, $sformatf("%s: core reset at edge %0d", what, edge_number));
      end else begin
        check(core_rst_n === 1'b0, $sformatf("%s: no core reset at edge %0d", what,
                                             edge_number));
      end
    end
    check(low_seen == int'(CORE_MIN), $sformatf("%s: core reset for %0d cycles, expected %0d",
                                                what, low_seen, CORE_MIN));
    resets_seen++;
  endtask

  task automatic flip_core_sync(input int copy, input int stage);
    case (copy)
      0: begin
        if (stage < 2) u_core.g_copy[0].u_sync.stage_q[stage] = ~u_core.g_copy[0].u_sync.stage_q[stage];
        else u_core.g_copy[0].filter_q = ~u_core.g_copy[0].filter_q;
      end
      1: begin
        if (stage < 2) u_core.g_copy[1].u_sync.stage_q[stage] = ~u_core.g_copy[1].u_sync.stage_q[stage];
        else u_core.g_copy[1].filter_q = ~u_core.g_copy[1].filter_q;
      end
      default: begin
        if (stage < 2) u_core.g_copy[2].u_sync.stage_q[stage] = ~u_core.g_copy[2].u_sync.stage_q[stage];
        else u_core.g_copy[2].filter_q = ~u_core.g_copy[2].filter_q;
      end
    endcase
  endtask

  task automatic flip_leaf(input int copy, input int leaf);
    case (leaf)
      0: u_tree.g_leaf[0].u_leaf.copy_q[copy] = ~u_tree.g_leaf[0].u_leaf.copy_q[copy];
      1: u_tree.g_leaf[1].u_leaf.copy_q[copy] = ~u_tree.g_leaf[1].u_leaf.copy_q[copy];
      default: u_tree.g_leaf[2].u_leaf.copy_q[copy] = ~u_tree.g_leaf[2].u_leaf.copy_q[copy];
    endcase
  endtask

  task automatic core_idle(input int cycles, input string what);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      check(core_rst_n === 1'b1, $sformatf("%s: core reset asserted", what));
    end
  endtask

  // Pulses from one sample to longer than the minimum, each at a random
  // phase, then single upsets of the counter and synchronizers in and out of
  // a reset
  task automatic test_core();
    int lengths[$];
    lengths = '{1, 2, 3, 4, 7, 20, CORE_MIN - 1, CORE_MIN, CORE_MIN + 1, CORE_MIN + 2,
                CORE_MIN + 37};
    foreach (lengths[i]) begin
      core_pulse(lengths[i], 0, $sformatf("pin low for %0d edges", lengths[i]));
      core_idle(5 + $urandom_range(0, 10), $sformatf("after %0d edges", lengths[i]));
    end
    for (int n = 0; n < 12; n++) begin
      int at;
      at = 3 + $urandom_range(0, CORE_MIN);
      core_pulse(2 + (n % 3), at, $sformatf("short pulse, upset at edge %0d", at));
      core_idle(5, "after upset in reset");
    end
    core_split_pulse("pin pulse missed by copy 2");
    core_idle(5, "after pulse missed by copy 2");
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int bit_index = 0; bit_index < int'(CORE_MIN); bit_index++) begin
        @(negedge clk);
        flip_counter(copy, bit_index);
        core_idle(3, $sformatf("counter copy %0d bit %0d flipped", copy, bit_index));
      end
    end
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        @(negedge clk);
        flip_leaf(copy, leaf);
        core_idle(3, $sformatf("leaf %0d copy %0d flipped", leaf, copy));
      end
    end
    check(resets_seen == 10 + 12 + 1, $sformatf("%0d core resets taken, 23 applied", resets_seen));
  endtask

  // ---------------------------------------------------------------------------
  // Copies held wrong on their way to the leaves
  // ---------------------------------------------------------------------------

  // The copies in mask are held at value for length edges from the next one.
  // The leaves follow the copies only when two or more are held, and are
  // otherwise at idle, the value of every copy. The load on leaf 0 is
  // cleared only when the leaves are low.
  task automatic hold_copies(input logic [COPIES-1:0] mask, input logic value, input int length,
                             input logic idle, input string what);
    logic        expected;
    logic [15:0] count_before;
    bit          outvoted;
    outvoted = ($countones(mask) < 2);
    @(negedge clk);
    count_before = leaf_count_q;
    if (value) held_high = mask;
    else held_low = mask;
    for (int edge_number = 1; edge_number <= length + 2; edge_number++) begin
      @(posedge clk);
      #1;
      if (edge_number == length) begin
        held_low  = '0;
        held_high = '0;
      end
      expected = (!outvoted && edge_number <= length) ? value : idle;
      check(leaf_rst_n === {LEAVES{expected}}, $sformatf(
            "%s: leaves %b after edge %0d, expected all %b", what, leaf_rst_n, edge_number,
            expected));
    end
    if (outvoted && idle)
      check(leaf_count_q == count_before + 16'(length + 2), $sformatf(
            "%s: load counted %0d in %0d cycles", what, leaf_count_q - count_before, length + 2));
    else if (idle)
      check(leaf_count_q == 16'd1, $sformatf("%s: load at %0d, not cleared", what, leaf_count_q));
  endtask

  task automatic test_copies();
    int                lengths [$];
    logic [COPIES-1:0] pairs   [$];
    lengths = '{1, 2, 3, 5, 17, CORE_MIN + 40};
    pairs   = '{3'b011, 3'b101, 3'b110};
    leaf_model_on = 0;

    // Out of reset, one copy low resets nothing and two copies reset every
    // leaf for as long as they are held
    foreach (lengths[i]) begin
      for (int copy = 0; copy < COPIES; copy++)
        hold_copies(COPIES'(1 << copy), 1'b0, lengths[i], 1'b1, $sformatf(
                    "copy %0d low for %0d cycles", copy, lengths[i]));
      foreach (pairs[j])
        hold_copies(pairs[j], 1'b0, lengths[i], 1'b1, $sformatf(
                    "copies %b low for %0d cycles", pairs[j], lengths[i]));
    end

    // In a reset, one copy high releases nothing and two copies release
    // every leaf for as long as they are held
    set_pin(1'b0);
    while (core_copy_rst_n !== '0) @(posedge clk);
    foreach (lengths[i]) begin
      if (lengths[i] > int'(CORE_MIN)) continue;
      for (int copy = 0; copy < COPIES; copy++)
        hold_copies(COPIES'(1 << copy), 1'b1, lengths[i], 1'b0, $sformatf(
                    "copy %0d high in reset for %0d cycles", copy, lengths[i]));
      foreach (pairs[j])
        hold_copies(pairs[j], 1'b1, lengths[i], 1'b0, $sformatf(
                    "copies %b high in reset for %0d cycles", pairs[j], lengths[i]));
    end
    set_pin(1'b1);
    while (core_rst_n !== 1'b1) @(posedge clk);
    @(posedge clk);
    #1;
    check(leaf_rst_n === '1, "leaves not released after the reset");
    leaf_model_on = 1;
    core_idle(20, "after copies held");

    // One copy held high for the first and for the last cycle of a reset of
    // CORE_MIN cycles, and low for the first cycle after it. The leaves must
    // be low after exactly edges 4 to CORE_MIN + 3 of the pin pulse.
    leaf_model_on = 0;
    for (int copy = 0; copy < COPIES; copy++) begin
      set_pin(1'b0);
      for (int edge_number = 1; edge_number <= int'(CORE_MIN) + 6; edge_number++) begin
        @(posedge clk);
        #1;
        check(leaf_rst_n === {LEAVES{edge_number < 4 || edge_number > int'(CORE_MIN) + 3}},
              $sformatf("copy %0d held at the reset edges: leaves %b after edge %0d", copy,
                        leaf_rst_n, edge_number));
        if (edge_number == 2) begin
          fork
            set_pin(1'b1);
          join_none
        end
        held_high = '0;
        held_low  = '0;
        if (edge_number == 3 || edge_number == int'(CORE_MIN) + 2) held_high = COPIES'(1 << copy);
        if (edge_number == int'(CORE_MIN) + 3) held_low = COPIES'(1 << copy);
      end
      core_idle(5, $sformatf("after copy %0d held at the reset edges", copy));
    end
    leaf_model_on = 1;
    core_idle(5, "after the reset edges");
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_in_n = 1'b0;
    count_model = '0;
    held_low = '0;
    held_high = '0;
    leaf_model_on = 1;

    // Power-up with the pin low for the whole core minimum
    repeat (CORE_MIN + 6) @(posedge clk);
    #1;
    check(rst_n === 1'b0, "power-up: rst_n not low");
    check(core_rst_n === 1'b0, "power-up: core rst_n not low");
    set_pin(1'b1);
    @(posedge clk);
    #1;
    check(rst_n === 1'b0, "power-up: released after one edge");
    @(posedge clk);
    #1;
    check(rst_n === 1'b1, "power-up: not released after two edges");
    check(core_rst_n === 1'b1, "power-up: core reset not released after two edges");
    count_model = count_q;
    run_clean(20, "after power-up");

    if (test_name == "prim_rst_sync_copies") begin
      test_copies();
      if (errors == 0) begin
        $display("TEST PASSED %s", test_name);
        $finish;
      end else begin
        $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
        $fatal(1);
      end
    end

    if (test_name == "prim_rst_sync_core") begin
      test_core();
      if (errors == 0) begin
        $display("FIGURE prim_rst_sync_core_min_cycles %0d", CORE_MIN);
        $display("TEST PASSED %s", test_name);
        $finish;
      end else begin
        $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
        $fatal(1);
      end
    end

    // Every flop of every copy flipped once while running, at random points
    // of the cycle
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        @(negedge clk);
        #($urandom_range(0, 4));
        flip(copy, stage);
        run_clean(6, $sformatf("copy %0d stage %0d flipped", copy, stage));
      end
    end

    // A whole copy wrong at once, and one flop of each copy in turn on
    // consecutive cycles
    for (int copy = 0; copy < COPIES; copy++) begin
      @(negedge clk);
      for (int stage = 0; stage < STAGES; stage++) flip(copy, stage);
      run_clean(6, $sformatf("copy %0d wholly flipped", copy));
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        @(negedge clk);
        flip(copy, stage);
        run_clean(1, $sformatf("stage %0d flipped in copy %0d after copy %0d", stage, copy,
                               copy - 1));
      end
      run_clean(5, $sformatf("stage %0d walk", stage));
    end

    // A pin low for one sample is filtered
    for (int n = 0; n < 20; n++) begin
      @(negedge clk);
      #($urandom_range(1, 3));
      rst_in_n = 1'b0;
      @(posedge clk);
      #($urandom_range(1, 3));
      rst_in_n = 1'b1;
      count_model = count_model + 1'b1;
      run_clean(6, "single-sample pin low");
    end

    // Real resets at random phases, of two cycles and longer
    for (int n = 0; n < 10; n++) begin
      real_reset(n % 4, $sformatf("reset %0d", n));
      run_clean(10 + $urandom_range(0, 10), $sformatf("after reset %0d", n));
    end

    // Upsets during a reset do not release it
    set_pin(1'b0);
    repeat (ENTRY_EDGES) @(posedge clk);
    #1;
    check(rst_n === 1'b0, "held reset: not asserted");
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        @(negedge clk);
        flip(copy, stage);
        hold_reset(4, $sformatf("copy %0d stage %0d flipped in reset", copy, stage));
      end
    end
    set_pin(1'b1);
    @(posedge clk);
    @(posedge clk);
    #1;
    check(rst_n === 1'b1, "held reset: not released");
    count_model = count_q;

    // A reset that starts in the cycle after an upset
    for (int copy = 0; copy < COPIES; copy++) begin
      run_clean(5, "before upset and reset");
      @(negedge clk);
      flip(copy, 1);
      real_reset(1, $sformatf("reset after copy %0d upset", copy));
    end
    run_clean(10, "end");

    check(resets_seen == 13, $sformatf("%0d real resets taken, 13 applied", resets_seen));
    if (errors == 0) begin
      $display("FIGURE prim_rst_sync_real_resets %0d", resets_seen);
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1);
    end
  end

endmodule
