// =============================================================================
// costorder_tb.sv
// Cost-order matrix testbench
// =============================================================================

module costorder_tb;

  import hmk_pkg::*;

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int CYCLES = 20000;

  logic                                  clk;
  logic                                  rst_n;
  int                                    cycle;
  int                                    errors;
  string                                 test_name;
  int                                    seed;

  cfg_t                                  cfg_value;
  logic  [NUM_PORTS-1:0][ESTIMATE_W-1:0] estimate;
  logic  [NUM_PORTS-1:0][    HINT_W-1:0] hint;
  logic  [NUM_PORTS-1:0][ NUM_PORTS-1:0] order;
  logic  [NUM_PORTS-1:0][    COST_W-1:0] cost;
  int                                    expected_cost  [NUM_PORTS];
  bit                                    expected_ready;
  int                                    saturated;
  int                                    ties;

  hmk_cfg_if cfg_bus ();

  assign cfg_bus.cfg         = cfg_value;
  assign cfg_bus.port_live   = '1;
  assign cfg_bus.port_dead   = '0;
  assign cfg_bus.vc0_closing = '0;

  hmk_costorder u_costorder (
      .clk     (clk),
      .rst_n   (rst_n),
      .estimate(estimate),
      .hint    (hint),
      .cfg     (cfg_bus),
      .order   (order),
      .cost    (cost)
  );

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
  // Check against the inputs of the previous cycle
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && expected_ready) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (int'(cost[i]) != expected_cost[i])
          fail($sformatf("cost %0d is %0d, expected %0d", i, cost[i], expected_cost[i]));
        for (int j = 0; j < NUM_PORTS; j++) begin
          bit cheaper;
          cheaper = i != j && (expected_cost[i] < expected_cost[j]
                               || (expected_cost[i] == expected_cost[j] && i < j));
          if (order[i][j] != cheaper)
            fail($sformatf("order[%0d][%0d] is %0d, expected %0d", i, j, order[i][j], cheaper));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    test_name = "costorder_random";
    seed      = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors         = 0;
    expected_ready = 0;
    cfg_value      = '0;
    estimate       = '0;
    hint           = '0;
    rst_n          = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      // Narrow value ranges in some stretches so that ties are common
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ((n / 500) % 2 == 0) begin
          estimate[p] = ESTIMATE_W'($urandom);
          hint[p]     = HINT_W'($urandom);
        end else begin
          estimate[p] = ESTIMATE_W'($urandom_range(3));
          hint[p]     = HINT_W'($urandom_range(1));
        end
      end
      if (n % 100 == 0) cfg_value.cost_shift = 3'($urandom);
      @(posedge clk);
      #1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        int value;
        value = int'(estimate[p]) + (int'(hint[p]) << cfg_value.cost_shift);
        if (value > 255) saturated++;
        expected_cost[p] = (value > 255) ? 255 : value;
        for (int q = 0; q < p; q++) if (expected_cost[q] == expected_cost[p]) ties++;
      end
      expected_ready = 1;
    end
    @(negedge clk);
    if (saturated == 0) fail("no saturated cost");
    if (ties == 0) fail("no equal costs");
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
