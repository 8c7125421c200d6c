// =============================================================================
// tb_arb.sv
// Round-robin and age arbiter test
// =============================================================================

module tb_arb;

  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned CHECKS = 4;

  logic               clk;
  logic               rst_n;
  logic  [CHECKS-1:0] done;
  int                 check_errors           [CHECKS];
  string              test_name = "prim_arb";
  int                 seed = 1;
  int                 cycle = 0;

  rr_check #(
      .N(5)
  ) u_rr5 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(check_errors[0])
  );

  rr_check #(
      .N(8)
  ) u_rr8 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(check_errors[1])
  );

  age_check #(
      .N(6)
  ) u_age6 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(check_errors[2])
  );

  age_check #(
      .N(8)
  ) u_age8 (
      .clk   (clk),
      .rst_n (rst_n),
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
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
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
