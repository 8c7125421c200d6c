// =============================================================================
// hmk_ecc_reg.sv
// SEC-DED coded register with write-back
// =============================================================================

module hmk_ecc_reg #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             we,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q,
    output logic             mismatch,
    output logic             corrected,
    output logic             uncorrectable
);

  localparam int unsigned CHECK_W = hmk_pkg::secded_check_w(WIDTH);

  logic [CHECK_W+WIDTH-1:0] stored_q;
  logic [      CHECK_W-1:0] syndrome;
  logic [        WIDTH-1:0] next;
  logic [      CHECK_W-1:0] next_check;
  logic [      CHECK_W-1:0] reset_check;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  hmk_secded_dec #(
      .DATA_W (WIDTH),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data          (stored_q[WIDTH-1:0]),
      .check         (stored_q[CHECK_W+WIDTH-1:WIDTH]),
      .syndrome      (syndrome),
      .single_error  (corrected),
      .double_error  (uncorrectable),
      .data_corrected(q)
  );

  assign mismatch = |syndrome;

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------

  // The corrected value is written back every cycle. After a double error the
  // data as read is re-encoded, so uncorrectable is a single-cycle pulse.
  assign next = we ? d : q;

  hmk_secded_enc #(
      .DATA_W (WIDTH),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (next),
      .check(next_check)
  );

  hmk_secded_enc #(
      .DATA_W (WIDTH),
      .CHECK_W(CHECK_W)
  ) u_reset_enc (
      .data (RESET_VALUE),
      .check(reset_check)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_q <= {reset_check, RESET_VALUE};
    end else begin
      stored_q <= {next_check, next};
    end
  end

endmodule
