// =============================================================================
// hmk_fifo_prop.sv
// FIFO order, loss and status proof
// =============================================================================

module hmk_fifo_prop #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] wdata,
    input logic             pop
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] rdata;
  logic               full;
  logic               empty;
  logic [COUNT_W-1:0] count;

  hmk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .wdata(wdata),
      .pop  (pop),
      .rdata(rdata),
      .full (full),
      .empty(empty),
      .count(count)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Legal use
  // ---------------------------------------------------------------------------

  always_comb begin
    if (rst_n && pop) assume (!empty);
    if (rst_n && push && full) assume (pop);
  end

  // ---------------------------------------------------------------------------
  // Reference queue, head at index 0
  // ---------------------------------------------------------------------------

  logic        [WIDTH-1:0] queue       [DEPTH];
  int unsigned             queue_size;
  int unsigned             write_index;

  assign write_index = queue_size - 32'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_size <= 0;
    end else begin
      if (pop) begin
        for (int i = 0; i + 1 < DEPTH; i++) queue[i] <= queue[i+1];
      end
      if (push) queue[write_index] <= wdata;
      queue_size <= queue_size + 32'(push) - 32'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (started && rst_n) begin
      assert (32'(count) == queue_size);
      assert (empty == (queue_size == 0));
      assert (full == (queue_size == DEPTH));
      if (queue_size != 0) assert (rdata == queue[0]);
    end
  end

endmodule
