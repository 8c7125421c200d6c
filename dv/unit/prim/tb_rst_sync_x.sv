// =============================================================================
// tb_rst_sync_x.sv
// Core reset synchronizer and leaves started from unknown state
// =============================================================================

// Icarus runs this bench on the synchronizer and two leaves as elaborated by
// Yosys, with every flop unknown at time zero. The minimum is the
// specification's core reset length.
module tb_rst_sync_x;

  localparam int MIN_CYCLES = 160;
  localparam int POWER_UP_EDGES = 200;
  localparam int ENTRY_EDGES = 3;
  localparam int EXIT_EDGES = 2;
  localparam int RUN_CYCLES = 40;
  localparam int LEAVES = 2;

  logic               clk;
  logic               rst_in_n;
  logic               rst_n;
  logic  [LEAVES-1:0] leaf_rst_n;
  logic               rst_before_n;

  string              test_name = "prim_rst_sync_x";
  string              first_error = "";
  int                 errors = 0;

  rst_core_x_top u_dut (
      .clk       (clk),
      .rst_in_n  (rst_in_n),
      .sync_rst_n(rst_n),
      .leaf_rst_n(leaf_rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (first_error == "") first_error = what;
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  // rst_n is sampled just after each rising edge, and every leaf must hold
  // the value that rst_n had one edge before
  task automatic expect_reset(input logic value, input int cycles, input string what);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      check(rst_n === value, $sformatf("%s: rst_n is %b, expected %b", what, rst_n, value));
      check(leaf_rst_n === {LEAVES{rst_before_n}}, $sformatf(
            "%s: leaves are %b, expected %b", what, leaf_rst_n, {LEAVES{rst_before_n}}));
      rst_before_n = value;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("test=%s", test_name));

    // Power-up with the pin low. The synchronizer flops are unknown until
    // the pin has been sampled and the leaves until one edge later, so the
    // first edges are not checked.
    rst_in_n = 1'b0;
    repeat (ENTRY_EDGES) @(posedge clk);
    #1;
    check(rst_n === 1'b0, $sformatf("power-up: rst_n is %b after %0d edges", rst_n, ENTRY_EDGES));
    rst_before_n = 1'b0;
    expect_reset(1'b0, POWER_UP_EDGES - ENTRY_EDGES, "power-up");

    // Release, two edges later, and stay out of reset
    @(negedge clk);
    rst_in_n = 1'b1;
    expect_reset(1'b0, EXIT_EDGES - 1, "power-up release");
    expect_reset(1'b1, RUN_CYCLES, "after power-up");

    // A pin low at two edges gives exactly the minimum
    @(negedge clk);
    rst_in_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    check(rst_n === 1'b1, "short pulse: reset before the third edge");
    @(negedge clk);
    rst_in_n = 1'b1;
    expect_reset(1'b0, MIN_CYCLES, "short pulse");
    expect_reset(1'b1, RUN_CYCLES, "after short pulse");

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1);
    end
  end

endmodule
