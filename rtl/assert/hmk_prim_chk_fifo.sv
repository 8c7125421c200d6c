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

  overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop)
  else $error("hmk_fifo: push while full");

  underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("hmk_fifo: pop while empty");

  count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("hmk_fifo: count beyond depth");

  full_seen :
  cover property (@(posedge clk) disable iff (!rst_n) full);

endmodule
