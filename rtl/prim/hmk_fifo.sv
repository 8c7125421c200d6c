// =============================================================================
// hmk_fifo.sv
// Flop FIFO with first-word fall-through
// =============================================================================

module hmk_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] wdata,
    input  logic               pop,
    output logic [  WIDTH-1:0] rdata,
    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_W-1:0] LAST = POINTER_W'(DEPTH - 1);

  logic [    WIDTH-1:0] slot_q  [DEPTH];
  logic [POINTER_W-1:0] write_q;
  logic [POINTER_W-1:0] read_q;
  logic [  COUNT_W-1:0] count_q;
  logic                 do_push;
  logic                 do_pop;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign count = count_q;
  assign full = (count_q == COUNT_W'(DEPTH));
  assign empty = (count_q == '0);
  assign rdata = slot_q[read_q];

  // A push into a full FIFO is taken when a pop frees the head slot in the
  // same cycle. A push or pop that cannot be taken is dropped.
  assign do_pop = pop && !empty;
  assign do_push = push && (!full || do_pop);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (do_push) begin
      slot_q[write_q] <= wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (do_push) begin
        write_q <= (write_q == LAST) ? '0 : write_q + POINTER_W'(1'b1);
      end
      if (do_pop) begin
        read_q <= (read_q == LAST) ? '0 : read_q + POINTER_W'(1'b1);
      end
      if (do_push && !do_pop) begin
        count_q <= count_q + COUNT_W'(1'b1);
      end else if (do_pop && !do_push) begin
        count_q <= count_q - COUNT_W'(1'b1);
      end
    end
  end

endmodule
