// =============================================================================
// tb_secded.sv
// SEC-DED test over every code width in the router
// =============================================================================

module tb_secded;

  import hmk_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  // Widths of both builds, typed in so that each build's set is covered
  localparam int unsigned FLIT_DATA_W = 67;
  localparam int unsigned XBAR_SMALL_W = 81;
  localparam int unsigned XBAR_LARGE_W = 83;
  localparam int unsigned ENTRY_SMALL_W = 23;
  localparam int unsigned ENTRY_LARGE_W = 75;
  localparam int unsigned POINTER_DATA_W = 9;
  localparam int unsigned REPLAY_DATA_W = 72;
  localparam int unsigned CHECKS = 7;
  localparam int unsigned PREFIXES = 6;

  logic clk;
  logic [CHECKS-1:0] check_done;
  int check_errors[CHECKS];
  logic [PREFIXES-1:0] prefix_done;
  int prefix_errors[PREFIXES];
  string test_name = "prim_secded";
  int seed = 1;
  int cycle = 0;

  // ---------------------------------------------------------------------------
  // Width checks
  // ---------------------------------------------------------------------------

  secded_width_check #(
      .DATA_W (FLIT_DATA_W),
      .CHECK_W(8)
  ) u_flit (
      .done  (check_done[0]),
      .errors(check_errors[0])
  );
  secded_width_check #(
      .DATA_W (XBAR_SMALL_W),
      .CHECK_W(8)
  ) u_xbar_small (
      .done  (check_done[1]),
      .errors(check_errors[1])
  );
  secded_width_check #(
      .DATA_W (XBAR_LARGE_W),
      .CHECK_W(8)
  ) u_xbar_large (
      .done  (check_done[2]),
      .errors(check_errors[2])
  );
  secded_width_check #(
      .DATA_W (ENTRY_SMALL_W),
      .CHECK_W(6)
  ) u_entry_small (
      .done  (check_done[3]),
      .errors(check_errors[3])
  );
  secded_width_check #(
      .DATA_W (ENTRY_LARGE_W),
      .CHECK_W(8)
  ) u_entry_large (
      .done  (check_done[4]),
      .errors(check_errors[4])
  );
  secded_width_check #(
      .DATA_W (POINTER_DATA_W),
      .CHECK_W(5)
  ) u_pointer (
      .done  (check_done[5]),
      .errors(check_errors[5])
  );
  secded_width_check #(
      .DATA_W (REPLAY_DATA_W),
      .CHECK_W(8)
  ) u_replay (
      .done  (check_done[6]),
      .errors(check_errors[6])
  );

  // ---------------------------------------------------------------------------
  // Prefix checks
  // ---------------------------------------------------------------------------

  secded_prefix_check #(
      .SHORT_W(FLIT_DATA_W),
      .LONG_W (XBAR_SMALL_W),
      .CHECK_W(8)
  ) u_prefix0 (
      .done  (prefix_done[0]),
      .errors(prefix_errors[0])
  );
  secded_prefix_check #(
      .SHORT_W(FLIT_DATA_W),
      .LONG_W (XBAR_LARGE_W),
      .CHECK_W(8)
  ) u_prefix1 (
      .done  (prefix_done[1]),
      .errors(prefix_errors[1])
  );
  secded_prefix_check #(
      .SHORT_W(REPLAY_DATA_W),
      .LONG_W (XBAR_LARGE_W),
      .CHECK_W(8)
  ) u_prefix2 (
      .done  (prefix_done[2]),
      .errors(prefix_errors[2])
  );
  secded_prefix_check #(
      .SHORT_W(ENTRY_LARGE_W),
      .LONG_W (120),
      .CHECK_W(8)
  ) u_prefix3 (
      .done  (prefix_done[3]),
      .errors(prefix_errors[3])
  );
  secded_prefix_check #(
      .SHORT_W(ENTRY_SMALL_W),
      .LONG_W (26),
      .CHECK_W(6)
  ) u_prefix4 (
      .done  (prefix_done[4]),
      .errors(prefix_errors[4])
  );
  secded_prefix_check #(
      .SHORT_W(POINTER_DATA_W),
      .LONG_W (11),
      .CHECK_W(5)
  ) u_prefix5 (
      .done  (prefix_done[5]),
      .errors(prefix_errors[5])
  );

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

  initial begin
    int errors;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // Package widths must match the ones tested here
`ifdef HMK_LARGE
    errors = int'(XBAR_BITS != XBAR_LARGE_W) + int'(ENTRY_W != ENTRY_LARGE_W);
`else
    errors = int'(XBAR_BITS != XBAR_SMALL_W) + int'(ENTRY_W != ENTRY_SMALL_W);
`endif
    errors += int'(FLIT_BITS != FLIT_DATA_W) + int'(SLOT_W != POINTER_DATA_W);
    errors += int'(FLIT_CHECK_W != 8) + int'(POINTER_CHECK_W != 5);
    if (errors != 0) $display("ERROR package widths differ from the tested set");

    wait (&check_done && &prefix_done);
    for (int i = 0; i < CHECKS; i++) errors += check_errors[i];
    for (int i = 0; i < PREFIXES; i++) errors += prefix_errors[i];
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
