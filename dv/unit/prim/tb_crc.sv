// =============================================================================
// tb_crc.sv
// Link CRC-8 and control CRC-16 test
// =============================================================================

module tb_crc;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned RANDOM_WORDS = 5000;
  localparam int unsigned BODIES = 16;

  // Polynomials and start values as specified, kept apart from the package
  localparam logic [7:0] POLY8 = 8'h2F;
  localparam logic [15:0] POLY16 = 16'h1021;
  localparam logic [15:0] INIT16 = 16'hFFFF;

  // CRC-16/CCITT-FALSE of the ASCII string 123456
  localparam logic [47:0] ANCHOR_DATA = 48'h31_32_33_34_35_36;
  localparam logic [15:0] ANCHOR_CRC = 16'h2EF4;

  logic         clk;
  logic  [ 7:0] seq_context;
  logic  [71:0] body;
  logic  [ 7:0] crc;
  logic  [47:0] data;
  logic  [15:0] crc16;

  string        test_name = "prim_crc";
  string        first_error = "";
  int           errors = 0;
  int           seed = 1;
  int           cycle = 0;

  hmk_crc8 u_crc8 (
      .seq_context(seq_context),
      .body       (body),
      .crc        (crc)
  );

  hmk_crc16 u_crc16 (
      .data(data),
      .crc (crc16)
  );

  // ---------------------------------------------------------------------------
  // Bitwise models
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] model8(input logic [7:0] context_value,
                                        input logic [71:0] body_value);
    logic [79:0] message = {context_value, body_value};
    logic [ 7:0] state = 8'h00;
    for (int i = 79; i >= 0; i--) begin
      logic feedback = state[7] ^ message[i];
      state = {state[6:0], 1'b0} ^ (feedback ? POLY8 : 8'h00);
    end
    return state;
  endfunction

  function automatic logic [15:0] model16(input logic [47:0] value);
    logic [15:0] state = INIT16;
    for (int i = 47; i >= 0; i--) begin
      logic feedback = state[15] ^ value[i];
      state = {state[14:0], 1'b0} ^ (feedback ? POLY16 : 16'h0000);
    end
    return state;
  endfunction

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
      if (errors < 10) $display("ERROR %s", what);
    end
  endfunction

  function automatic logic [71:0] random_body();
    return {$urandom, $urandom, 8'($urandom)};
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    logic [7:0] seen[256];
    logic [7:0] alias_difference;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // Random words against the model
    for (int n = 0; n < RANDOM_WORDS; n++) begin
      seq_context = 8'($urandom);
      body        = random_body();
      data        = {$urandom, 16'($urandom)};
      #1;
      check(crc == model8(seq_context, body), $sformatf(
            "crc8 %h, model %h", crc, model8(seq_context, body)));
      check(crc16 == model16(data), $sformatf("crc16 %h, model %h", crc16, model16(data)));
    end

    // Every single-bit flip of the word is detected
    body = random_body();
    seq_context = 8'($urandom);
    #1;
    seen[0] = crc;
    for (int b = 0; b < 72; b++) begin
      body[b] = ~body[b];
      #1;
      check(crc != seen[0], $sformatf("body bit %0d flip undetected", b));
      body[b] = ~body[b];
    end

    // Every context difference changes the CRC, so no burst of up to eight
    // bits in the sequence field goes unseen
    for (int n = 0; n < BODIES; n++) begin
      body = random_body();
      for (int c = 0; c < 256; c++) begin
        seq_context = 8'(c);
        #1;
        seen[c] = crc;
        check(crc == model8(seq_context, body), $sformatf("context %0d: crc8 differs", c));
        for (int earlier = 0; earlier < c; earlier++) begin
          check(seen[earlier] != crc, $sformatf("contexts %0d and %0d alias", earlier, c));
        end
      end
    end

    // Contexts 63 and 64 differ by exactly x^3 for any body
    alias_difference = 8'h00;
    for (int n = 0; n < BODIES; n++) begin
      body        = random_body();
      seq_context = 8'd63;
      #1;
      alias_difference = crc;
      seq_context = 8'd64;
      #1;
      alias_difference ^= crc;
      check(alias_difference == 8'h08, $sformatf("context 63/64 difference %h", alias_difference));
      check((model8(8'd63, body) ^ model8(8'd64, body)) == 8'h08, "model 63/64 difference");
    end
    $display("FIGURE crc8 context 63 vs 64 difference = 8'h%02h (CRC bit 3 only)",
             alias_difference);

    // Reference value
    data = ANCHOR_DATA;
    #1;
    check(crc16 == ANCHOR_CRC, $sformatf("crc16 of 123456 is %h", crc16));
    check(model16(ANCHOR_DATA) == ANCHOR_CRC, "crc16 model misses the reference value");

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1);
    end
  end

endmodule
