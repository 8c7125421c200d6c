// =============================================================================
// hmk_secded_dec.sv
// Hsiao SEC-DED syndrome and single-bit correction
// =============================================================================

module hmk_secded_dec #(
    parameter int unsigned DATA_W  = hmk_pkg::FLIT_BITS,
    parameter int unsigned CHECK_W = hmk_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [CHECK_W-1:0] check,
    output logic [CHECK_W-1:0] syndrome,
    output logic               single_error,
    output logic               double_error,
    output logic [ DATA_W-1:0] data_corrected
);

  // ---------------------------------------------------------------------------
  // Column table
  // ---------------------------------------------------------------------------

  // Same column order as hmk_secded_enc
  function automatic logic [DATA_W-1:0][CHECK_W-1:0] hsiao_columns();
    logic [DATA_W-1:0][CHECK_W-1:0] columns;
    int unsigned found;
    columns = '0;
    found   = 0;
    for (int unsigned weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CHECK_W); value++) begin
        if ($countones(value) == weight && found < DATA_W) begin
          columns[found] = CHECK_W'(value);
          found++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [DATA_W-1:0][CHECK_W-1:0] COLUMNS = hsiao_columns();

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------

  logic [CHECK_W-1:0] recomputed;

  hmk_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (data),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ check;

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------

  logic [DATA_W-1:0] flip;
  logic              check_bit_error;

  always_comb begin
    for (int j = 0; j < DATA_W; j++) begin
      flip[j] = (syndrome == COLUMNS[j]);
    end
  end

  assign check_bit_error = ($countones(syndrome) == 1);
  assign single_error    = check_bit_error || (|flip);
  assign double_error    = (|syndrome) && !single_error;
  assign data_corrected  = data ^ flip;

endmodule
