// =============================================================================
// tb_ram.sv
// RAM wrapper test, behavioral or macro tiles
// =============================================================================

module tb_ram;

  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned CHECKS = 4;

  logic               clk;
  logic  [CHECKS-1:0] done;
  int                 check_errors           [CHECKS];
  string              test_name = "prim_ram";
  int                 seed = 1;
  int                 cycle = 0;

  // Sizes above 4096 bits tile macros in the synthesis view, with a partial
  // last row of tiles and unused upper columns
  ram_1r1w_check #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_1r1w_small (
      .clk   (clk),
      .done  (done[0]),
      .errors(check_errors[0])
  );

  ram_1r1w_check #(
      .WIDTH(75),
      .DEPTH(200)
  ) u_1r1w_tiled (
      .clk   (clk),
      .done  (done[1]),
      .errors(check_errors[1])
  );

  ram_1rw_check #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_1rw_small (
      .clk   (clk),
      .done  (done[2]),
      .errors(check_errors[2])
  );

  ram_1rw_check #(
      .WIDTH(50),
      .DEPTH(3000)
  ) u_1rw_tiled (
      .clk   (clk),
      .done  (done[3]),
      .errors(check_errors[3])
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

  initial begin
    int errors;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
`ifdef SYNTHESIS
    $display("1r1w tiles %0d x %0d, 1rw tiles %0d x %0d", u_1r1w_tiled.u_ram.g_macro.ROWS,
             u_1r1w_tiled.u_ram.g_macro.COLUMNS, u_1rw_tiled.u_ram.g_macro.ROWS,
             u_1rw_tiled.u_ram.g_macro.COLUMNS);
`endif
    wait (&done);
    errors = 0;
    for (int i = 0; i < CHECKS; i++) errors += check_errors[i];
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
