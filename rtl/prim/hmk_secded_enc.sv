// =============================================================================
// hmk_secded_enc.sv
// Hsiao SEC-DED check bit encoder
// =============================================================================

module hmk_secded_enc #(
    parameter int unsigned DATA_W  = hmk_pkg::FLIT_BITS,
    parameter int unsigned CHECK_W = hmk_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  // ---------------------------------------------------------------------------
  // Column table
  // ---------------------------------------------------------------------------

  // Data bit j takes the j-th column of odd weight three or more, ordered by
  // weight and then by value. A shorter word therefore uses a prefix of the
  // columns of a longer one with the same CHECK_W, which the crossbar relies on.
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

  if (DATA_W > (1 << (CHECK_W - 1)) - CHECK_W) begin : g_width_check
    $error("hmk_secded_enc: CHECK_W too small for DATA_W");
  end

  // ---------------------------------------------------------------------------
  // Parity tree
  // ---------------------------------------------------------------------------

  always_comb begin
    check = '0;
    for (int j = 0; j < DATA_W; j++) begin
      check ^= COLUMNS[j] & {CHECK_W{data[j]}};
    end
  end

endmodule
