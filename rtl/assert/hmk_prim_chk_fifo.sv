// =============================================================================
// hmk_prim_chk_fifo.sv
// FIFO overflow, underflow and status checks
// =============================================================================

module hmk_prim_chk_fifo #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               full,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // Checks start after a reset of two cycles or more, because state is
  // random before it and the synchronizer output can glitch at power-up
  logic reset_low = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  overflow :
  assert property (@(posedge clk) disable iff (!checking) push && full |-> pop)
  else $error("hmk_fifo: push while full");

  underflow :
  assert property (@(posedge clk) disable iff (!checking) pop |-> !empty)
  else $error("hmk_fifo: pop while empty");

  count_range :
  assert property (@(posedge clk) disable iff (!checking) 32'(count) <= DEPTH)
  else $error("hmk_fifo: count beyond depth");

  full_seen :
  cover property (@(posedge clk) disable iff (!checking) full);

endmodule
