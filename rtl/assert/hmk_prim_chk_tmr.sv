// =============================================================================
// hmk_prim_chk_tmr.sv
// Voted register repair checks
// =============================================================================

module hmk_prim_chk_tmr #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             we,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q,
    input logic             mismatch,
    input logic [WIDTH-1:0] copy_0,
    input logic [WIDTH-1:0] copy_1,
    input logic [WIDTH-1:0] copy_2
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
  // Copies and written value
  // ---------------------------------------------------------------------------

  logic             clean;
  logic             single;
  logic [WIDTH-1:0] expected_q;
  logic             single_q;

  assign clean  = (copy_0 == copy_1) && (copy_1 == copy_2);
  assign single = !clean && ((copy_0 == copy_1) || (copy_1 == copy_2) || (copy_0 == copy_2));

  always_ff @(posedge clk) begin
    if (!rst_n) expected_q <= RESET_VALUE;
    else expected_q <= we ? d : q;
    single_q <= rst_n && single;
  end

  // ---------------------------------------------------------------------------
  // Repair rules
  // ---------------------------------------------------------------------------

  tmr_value :
  assert property (@(posedge clk) disable iff (!checking) (clean || single) |-> q == expected_q)
  else $error("hmk_tmr_reg: q %h, written %h", q, expected_q);

  tmr_mismatch :
  assert property (@(posedge clk) disable iff (!checking) mismatch == !clean)
  else $error("hmk_tmr_reg: mismatch %b with copies %h %h %h", mismatch, copy_0, copy_1, copy_2);

  // The state after the edge is read at the falling edge, because a bench can
  // place the next upset in the cycle that follows the repair.
  tmr_repaired :
  assert property (@(negedge clk) disable iff (!checking) single_q |-> clean)
  else $error("hmk_tmr_reg: upset copy not rewritten");

endmodule
