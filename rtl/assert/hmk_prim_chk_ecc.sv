// =============================================================================
// hmk_prim_chk_ecc.sv
// Coded register repair checks
// =============================================================================

module hmk_prim_chk_ecc #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0,
    parameter int unsigned             CHECK_W     = hmk_pkg::secded_check_w(WIDTH)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     we,
    input logic [        WIDTH-1:0] d,
    input logic [        WIDTH-1:0] q,
    input logic                     mismatch,
    input logic                     corrected,
    input logic                     uncorrectable,
    input logic [CHECK_W+WIDTH-1:0] stored
);

  logic reset_low = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  // ---------------------------------------------------------------------------
  // Distance from the codeword of the written value
  // ---------------------------------------------------------------------------

  logic        [  WIDTH-1:0] expected_q;
  logic        [CHECK_W-1:0] expected_check;
  int unsigned               flips;
  logic                      single_q;

  hmk_secded_enc #(
      .DATA_W (WIDTH),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (expected_q),
      .check(expected_check)
  );

  assign flips = $countones(stored ^ {expected_check, expected_q});

  // A double error loses the value, and the register keeps the data as read
  always_ff @(posedge clk) begin
    if (!rst_n) expected_q <= RESET_VALUE;
    else if (we) expected_q <= d;
    else if (flips > 1) expected_q <= q;
    single_q <= rst_n && (flips == 1);
  end

  // ---------------------------------------------------------------------------
  // Repair rules
  // ---------------------------------------------------------------------------

  ecc_clean :
  assert property (@(posedge clk) disable iff (!checking)
      flips == 0 |-> q == expected_q && !mismatch && !corrected && !uncorrectable)
  else
    $error(
        "hmk_ecc_reg: clean word read as %h, flags %b%b%b", q, mismatch, corrected, uncorrectable
    );

  ecc_single :
  assert property (@(posedge clk) disable iff (!checking)
      flips == 1 |-> q == expected_q && mismatch && corrected && !uncorrectable)
  else $error("hmk_ecc_reg: single error read as %h, written %h", q, expected_q);

  ecc_double :
  assert property (@(posedge clk) disable iff (!checking)
      flips == 2 |-> mismatch && !corrected && uncorrectable)
  else $error("hmk_ecc_reg: double error not flagged");

  // The state after the edge is read at the falling edge, because a bench can
  // place the next upset in the cycle that follows the repair.
  ecc_repaired :
  assert property (@(negedge clk) disable iff (!checking) single_q |-> flips == 0)
  else $error("hmk_ecc_reg: corrected word not written back");

endmodule
