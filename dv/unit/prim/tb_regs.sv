// =============================================================================
// tb_regs.sv
// Voted and coded register and reset synchronizer test
// =============================================================================

module tb_regs;

  localparam int unsigned WIDTH = 12;
  localparam logic [WIDTH-1:0] RESET_VALUE = 12'hA5C;
  localparam int unsigned CHECK_W = 6;
  localparam int unsigned CODE_W = WIDTH + CHECK_W;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic              clk;
  logic              rst_in_n;
  logic              rst_n;
  logic              we;
  logic  [WIDTH-1:0] d;
  logic  [WIDTH-1:0] tmr_q;
  logic              tmr_mismatch;
  logic  [WIDTH-1:0] ecc_q;
  logic              ecc_mismatch;
  logic              ecc_corrected;
  logic              ecc_uncorrectable;

  string             test_name = "prim_regs";
  string             first_error = "";
  int                errors = 0;
  int                seed = 1;
  int                cycle = 0;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  hmk_rst_sync u_rst_sync (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .rst_n   (rst_n)
  );

  hmk_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_tmr (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (we),
      .d       (d),
      .q       (tmr_q),
      .mismatch(tmr_mismatch)
  );

  hmk_ecc_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_ecc (
      .clk          (clk),
      .rst_n        (rst_n),
      .we           (we),
      .d            (d),
      .q            (ecc_q),
      .mismatch     (ecc_mismatch),
      .corrected    (ecc_corrected),
      .uncorrectable(ecc_uncorrectable)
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

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (first_error == "") first_error = what;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] expected;

  // Registered value model, updated at each rising edge
  task automatic step(input bit write, input logic [WIDTH-1:0] value);
    we = write;
    d  = value;
    @(posedge clk);
    if (write) expected = value;
    #1;
  endtask

  task automatic check_clean(input string where);
    check(tmr_q == expected, $sformatf("%s: tmr q %h, expected %h", where, tmr_q, expected));
    check(!tmr_mismatch, $sformatf("%s: tmr mismatch", where));
    check(ecc_q == expected, $sformatf("%s: ecc q %h, expected %h", where, ecc_q, expected));
    check(!ecc_mismatch && !ecc_corrected && !ecc_uncorrectable, $sformatf(
          "%s: ecc flags set", where));
  endtask

  initial begin
    logic [ WIDTH-1:0] saved;
    logic [CODE_W-1:0] code;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_in_n = 1'b0;
    we       = 1'b0;
    d        = '0;
    expected = RESET_VALUE;

    // Reset synchronizer: release reaches rst_n on the second edge
    repeat (4) @(posedge clk);
    #1;
    check(!rst_n, "rst_n high during reset");
    rst_in_n = 1'b1;
    @(posedge clk);
    #1;
    check(!rst_n, "rst_n released after one edge");
    @(posedge clk);
    #1;
    check(rst_n, "rst_n not released after two edges");
    check_clean("after reset");

    // Writes and holds
    for (int n = 0; n < 200; n++) begin
      step(($urandom % 2) == 0, WIDTH'($urandom));
      check_clean("write");
    end

    // TMR: flip every bit of every copy
    for (int copy = 0; copy < 3; copy++) begin
      for (int b = 0; b < WIDTH; b++) begin
        @(negedge clk);
        saved = expected ^ (WIDTH'(1) << b);
        case (copy)
          0: force u_tmr.copy_q[0] = saved;
          1: force u_tmr.copy_q[1] = saved;
          default: force u_tmr.copy_q[2] = saved;
        endcase
        #1;
        check(tmr_q == expected, $sformatf("tmr copy %0d bit %0d: vote wrong", copy, b));
        check(tmr_mismatch, $sformatf("tmr copy %0d bit %0d: mismatch not flagged", copy, b));
        case (copy)
          0: release u_tmr.copy_q[0];
          1: release u_tmr.copy_q[1];
          default: release u_tmr.copy_q[2];
        endcase
        #1;
        check(tmr_mismatch, $sformatf("tmr copy %0d bit %0d: flip lost before edge", copy, b));
        step(b % 3 == 0, WIDTH'($urandom));
        check_clean($sformatf("tmr copy %0d bit %0d repaired", copy, b));
      end
    end

    // ECC: every single flip, then every double flip
    for (int b = 0; b < CODE_W; b++) begin
      @(negedge clk);
      code = u_ecc.stored_q ^ (CODE_W'(1) << b);
      force u_ecc.stored_q = code;
      #1;
      check(ecc_q == expected, $sformatf("ecc single bit %0d: q %h, expected %h", b, ecc_q, expected
            ));
      check(ecc_corrected && !ecc_uncorrectable && ecc_mismatch, $sformatf(
            "ecc single bit %0d: flags", b));
      release u_ecc.stored_q;
      step(1'b0, '0);
      check_clean($sformatf("ecc single bit %0d repaired", b));
    end
    for (int b1 = 0; b1 < CODE_W; b1++) begin
      for (int b2 = b1 + 1; b2 < CODE_W; b2++) begin
        @(negedge clk);
        code = u_ecc.stored_q ^ (CODE_W'(1) << b1) ^ (CODE_W'(1) << b2);
        force u_ecc.stored_q = code;
        #1;
        check(!ecc_corrected && ecc_uncorrectable, $sformatf(
              "ecc double bits %0d %0d: not detected", b1, b2));
        release u_ecc.stored_q;
        saved = WIDTH'($urandom);
        step(1'b1, saved);
        check(tmr_q == expected && ecc_q == expected, $sformatf(
              "ecc double bits %0d %0d: rewrite lost", b1, b2));
        check(!ecc_corrected && !ecc_uncorrectable, $sformatf(
              "ecc double bits %0d %0d: flags after rewrite", b1, b2));
      end
    end

    // Reset in mid-operation
    step(1'b1, ~RESET_VALUE);
    rst_in_n = 1'b0;
    repeat (3) step(1'b1, WIDTH'($urandom));
    expected = RESET_VALUE;
    check_clean("reset while writing");
    rst_in_n = 1'b1;
    repeat (2) step(1'b0, '0);
    check_clean("after second reset");
    step(1'b1, 12'h123);
    check_clean("first write after reset");

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1);
    end
  end

endmodule
