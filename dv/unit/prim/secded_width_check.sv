// =============================================================================
// secded_width_check.sv
// SEC-DED encode and decode check for one width
// =============================================================================

module secded_width_check #(
    parameter int unsigned DATA_W  = 8,
    parameter int unsigned CHECK_W = 5,
    parameter int unsigned WORDS   = 8
) (
    output logic done,
    output int   errors
);

  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [ DATA_W-1:0] data_in;
  logic [CHECK_W-1:0] check_in;
  logic [CHECK_W-1:0] syndrome;
  logic               single_error;
  logic               double_error;
  logic [ DATA_W-1:0] data_corrected;

  hmk_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  hmk_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data          (data_in),
      .check         (check_in),
      .syndrome      (syndrome),
      .single_error  (single_error),
      .double_error  (double_error),
      .data_corrected(data_corrected)
  );

  // ---------------------------------------------------------------------------
  // Reference code
  // ---------------------------------------------------------------------------

  logic [CHECK_W-1:0] column[CODE_W];

  function automatic int weight_of(input int unsigned value);
    int count = 0;
    for (int b = 0; b < 32; b++) count += (value >> b) & 1;
    return count;
  endfunction

  // Data columns by weight then value, check bits as unit columns
  task automatic build_columns();
    int next = 0;
    for (int w = 3; w <= CHECK_W; w += 2) begin
      for (int unsigned v = 0; v < (1 << CHECK_W); v++) begin
        if (weight_of(v) == w && next < DATA_W) begin
          column[next] = CHECK_W'(v);
          next++;
        end
      end
    end
    if (next != DATA_W) begin
      $display("ERROR width %0d: only %0d columns", DATA_W, next);
      errors++;
    end
    for (int i = 0; i < CHECK_W; i++) column[DATA_W+i] = CHECK_W'(1) << i;
  endtask

  function automatic logic [CHECK_W-1:0] model_check(input logic [DATA_W-1:0] value);
    logic [CHECK_W-1:0] result = '0;
    for (int j = 0; j < DATA_W; j++) if (value[j]) result ^= column[j];
    return result;
  endfunction

  function automatic void fail(input string what);
    if (errors < 10) $display("ERROR width %0d: %s", DATA_W, what);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------

  task automatic apply(input logic [CODE_W-1:0] code);
    {check_in, data_in} = code;
    #1;
  endtask

  initial begin
    logic [DATA_W-1:0] word;
    logic [CODE_W-1:0] code;
    done   = 1'b0;
    errors = 0;
    build_columns();
    for (int n = 0; n < WORDS + 2; n++) begin
      if (n == 0) word = '0;
      else if (n == 1) word = '1;
      else for (int b = 0; b < DATA_W; b++) word[b] = 1'($urandom);
      data = word;
      #1;
      if (check !== model_check(word))
        fail($sformatf("check %h, expected %h", check, model_check(word)));
      code = {model_check(word), word};

      apply(code);
      if (syndrome != '0 || single_error || double_error || data_corrected != word)
        fail("clean word flagged");

      // Every single-bit error is corrected
      for (int b = 0; b < CODE_W; b++) begin
        apply(code ^ (CODE_W'(1) << b));
        if (!single_error || double_error) fail($sformatf("bit %0d: not single", b));
        if (syndrome != column[b]) fail($sformatf("bit %0d: syndrome %h", b, syndrome));
        if (data_corrected != word) fail($sformatf("bit %0d: not corrected", b));
      end

      // Every double-bit error is detected
      for (int b1 = 0; b1 < CODE_W; b1++) begin
        for (int b2 = b1 + 1; b2 < CODE_W; b2++) begin
          apply(code ^ (CODE_W'(1) << b1) ^ (CODE_W'(1) << b2));
          if (single_error || !double_error) fail($sformatf("bits %0d %0d: not double", b1, b2));
        end
      end
    end
    done = 1'b1;
  end

endmodule
