// =============================================================================
// secded_prefix_check.sv
// Prefix and linearity of two code widths
// =============================================================================

module secded_prefix_check #(
    parameter int unsigned SHORT_W = 8,
    parameter int unsigned LONG_W  = 11,
    parameter int unsigned CHECK_W = 5,
    parameter int unsigned WORDS   = 200
) (
    output logic done,
    output int   errors
);

  logic [SHORT_W-1:0] short_data;
  logic [ LONG_W-1:0] long_data;
  logic [ LONG_W-1:0] upper_data;
  logic [CHECK_W-1:0] short_check;
  logic [CHECK_W-1:0] long_check;
  logic [CHECK_W-1:0] upper_check;

  hmk_secded_enc #(
      .DATA_W (SHORT_W),
      .CHECK_W(CHECK_W)
  ) u_short (
      .data (short_data),
      .check(short_check)
  );

  hmk_secded_enc #(
      .DATA_W (LONG_W),
      .CHECK_W(CHECK_W)
  ) u_long (
      .data (long_data),
      .check(long_check)
  );

  hmk_secded_enc #(
      .DATA_W (LONG_W),
      .CHECK_W(CHECK_W)
  ) u_upper (
      .data (upper_data),
      .check(upper_check)
  );

  initial begin
    done   = 1'b0;
    errors = 0;
    for (int n = 0; n < WORDS; n++) begin
      for (int b = 0; b < SHORT_W; b++) short_data[b] = 1'($urandom);
      for (int b = 0; b < LONG_W; b++) upper_data[b] = (b >= SHORT_W) ? 1'($urandom) : 1'b0;

      // Zero-extended short word has the same code
      long_data = LONG_W'(short_data);
      #1;
      if (long_check != short_check) begin
        if (errors < 10)
          $display("ERROR prefix %0d in %0d: %h vs %h", SHORT_W, LONG_W, short_check, long_check);
        errors++;
      end

      // Code of the long word from the short code and the upper fields
      long_data = upper_data | LONG_W'(short_data);
      #1;
      if (long_check != (short_check ^ upper_check)) begin
        if (errors < 10) $display("ERROR linearity %0d in %0d", SHORT_W, LONG_W);
        errors++;
      end
    end
    done = 1'b1;
  end

endmodule
