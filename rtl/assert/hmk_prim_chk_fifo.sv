// =============================================================================
// hmk_prim_chk_fifo.sv
// FIFO overflow, underflow and status checks
// =============================================================================

module hmk_prim_chk_fifo #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] wdata,
    input logic               pop,
    input logic [  WIDTH-1:0] rdata,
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

  // ---------------------------------------------------------------------------
  // Order against a reference queue
  // ---------------------------------------------------------------------------

  logic        [WIDTH-1:0] queue      [DEPTH];
  int unsigned             queue_size;
  logic                    taken_pop;
  logic                    taken_push;

  assign taken_pop  = pop && (queue_size != 0);
  assign taken_push = push && ((queue_size < DEPTH) || taken_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_size <= 0;
    end else begin
      if (taken_pop) begin
        for (int i = 0; i + 1 < DEPTH; i++) queue[i] <= queue[i+1];
      end
      if (taken_push) queue[queue_size-32'(taken_pop)] <= wdata;
      queue_size <= queue_size + 32'(taken_push) - 32'(taken_pop);
    end
  end

  count_exact :
  assert property (@(posedge clk) disable iff (!checking)
      32'(count) == queue_size && empty == (queue_size == 0) && full == (queue_size == DEPTH))
  else $error("hmk_fifo: count %0d, %0d words held", count, queue_size);

  data_in_order :
  assert property (@(posedge clk) disable iff (!checking) (queue_size != 0) |-> rdata == queue[0])
  else $error("hmk_fifo: head %h, expected %h", rdata, queue[0]);

  full_seen :
  cover property (@(posedge clk) disable iff (!checking) full);

endmodule
